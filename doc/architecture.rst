Humpback-BP microarchitecture
=============================

Humpback-BP decodes sixteen syndrome streams (eight code blocks, X and Z
bases) on four identical belief-propagation engines. Everything runs on one
80 MHz clock with one active-low asynchronous reset whose release is
synchronized inside the block, so there is no clock-domain crossing.

.. code-block:: text

    syndromes        +--------+   +---------------+   +--------+   +--------+       corrections
    AXI4-S 64b ----->| hb_ing |-->| syndrome SRAM |-->| hb_ctx |<->| hb_eng |x4 -->| hb_cmt |--> AXI4-S 64b
    (TDEST=stream)   +--------+   +---------------+   +--------+   +--------+       +--------+    (TDEST=stream)
                         | window ready                ^  |  ^        | ticks, state     | carry, ring release
                         v                             |  |  |        v                  v
                     +----------+ dispatch, truncate   |  |  |    +----------+      +---------+
                     | hb_sched |----------------------+  |  +----| hb_ctab  |<-----| hb_csr  |<-- AXI4-Lite 32b
                     +----------+   stop requests         v       +----------+      +---------+--> irq
                                                    context SRAM

``hb_eng`` wraps the check-node array ``hb_cnu``, the variable-node array
``hb_vnu``, the edge memory ``hb_emem`` and the leg sequencer ``hb_relay``.
``hb_top`` instantiates it four times. Every size is a localparam in
``rtl/include/hb_defs.vh`` and the host map is in ``rtl/include/hb_regs.vh``.

The numbers and structures given here are the reference for both the model
in ``dv/model`` and the RTL, and where the two disagree this text decides
which one is fixed. What is seen at the ports and in the registers is given
in *Humpback-BP interface*.

Number formats
--------------

All log-likelihoods are natural-log ratios ln((1-p)/p) in fixed point with an
LSB of 1/4, so a positive value favours "no error". The formats take the
split into exception tag, sign and magnitude from the FPLibrary formats
(*FPLibrary v0.94 user documentation*, section 2.1).

.. list-table::
   :header-rows: 1

   * - Quantity
     - Bits
     - Encoding
   * - exception tag ``exn``
     - 2
     - 00 zero (an erasure, LLR exactly 0), 01 normal, 10 infinite (pinned),
       11 invalid
   * - prior
     - 9
     - ``[8:7]`` exn, ``[6]`` sign, ``[5:0]`` magnitude 0 to 63 (0 to 15.75)
   * - edge message (V2C and C2V)
     - 8
     - ``[7:6]`` exn, ``[5]`` sign, ``[4:0]`` magnitude 0 to 31 (0 to 7.75)
   * - marginal
     - 8
     - two's complement, -128 to 127 (-32 to 31.75)
   * - memory strength gamma
     - 6
     - two's complement, LSB 1/32, -32 to 31 (-1 to 31/32)
   * - check offset
     - 4
     - unsigned, LSB 1/4, 0 to 15

A sign bit of 1 means negative. Messages are canonical. Every finite value of
zero is written as ``8'b00_0_00000`` and every nonzero finite value has exn 01.
An infinite message has magnitude field 0. The value of a message in LSB is
``(-1)^sign * magnitude`` for exn 00 and 01. The invalid tag is never produced
by a correct design, and any unit that receives it raises an integrity error.

Prior conversion
~~~~~~~~~~~~~~~~

The host writes each variable type's error probability as an IEEE 754
binary32 value. ``hb_ctab`` converts it once, at the write, into the 9-bit
prior. The exact rule, which the model implements with exact rational
arithmetic, is as follows.

* NaN, a negative value (other than -0.0) and a value above 1.0 are refused.
* p = 0 (either sign of zero) gives +infinity, ``9'b10_0_000000``.
* p = 1 gives -infinity, ``9'b10_1_000000``.
* p = 0.5 gives the zero tag, ``9'b00_0_000000``.
* Otherwise let L = ln((1-p)/p) and k = the integer nearest to 4 ``|L|``,
  with ties rounded away from zero. k is limited to 63. The sign is that of L.
  A result of k = 0 is encoded as the zero tag, otherwise exn is 01.

The hardware never computes a logarithm. For p < 0.5, k >= j exactly when
p <= t_j = 1 / (1 + exp((j - 0.5) / 4)), so k is the number of thresholds
t_1 .. t_63 that p does not exceed. For p > 0.5 the same table is applied
to 1 - p, which is exact in binary32 for p in [0.5, 1]. Threshold j is
stored as the bit pattern of the largest binary32 value x with
1 / (1 + exp((j - 0.5) / 4)) >= x, so that a comparison of bit patterns
gives the exact answer for every binary32 input. The table
``rtl/ctab/hb_prior_thresholds.vh`` is written by
``rtl/ctab/gen_prior_thresholds.py`` and committed with it.

Check-node correction
~~~~~~~~~~~~~~~~~~~~~

The correction is the Gaussian-log function behind LNS addition and
subtraction (*FPLibrary v0.94 user documentation*, section 3.1),
f(z) = ln(1 + e^-z), tabled in message LSBs:
G(z) = floor(4 f(z / 4) + 1/2) for z = 0 .. 63. G(0) = 3, and G(z) = 0 for
z >= 9. The table ``rtl/eng/hb_corr_table.vh`` is written by
``rtl/eng/gen_corr_table.py``.

Window graph and engine numbering
---------------------------------

A window holds rounds t = 0..7 of one stream. For base check c (0..143) and
base data qubit q (0..287) it has data variables (q, t), measurement
variables (c, t) and checks (c, t). Check (c, t) joins its six data qubits in
round t on slots 0 to 5, measurement (c, t) on slot 6 and measurement
(c, t-1) on slot 7. In round 0, slot 7 stands for the previous window's
committed flip m(c, -1). That carry is folded into the round-0 syndrome at
load, and slot 7 of round 0 carries a pinned +infinity. Measurement (c, 7)
has only one check in the window.

The syndrome of check (c, t) is the detection event e(c, t), which is the
XOR of the raw syndromes of rounds t and t-1, and for t = 0 it is additionally
XORed with the carry of check c.

Every engine always runs the full-size graph of 288 qubits and 144 checks.
A smaller code is embedded in it. The unused positions are padding
variables, whose variable type the host gives a probability of 0 (pinned
+infinity), and padding checks, whose syndrome is 0. Padding checks connect
only to padding variables.

Rounds are the SIMD dimension. Data edges never cross rounds, so every
memory word holds the same base edge for all 8 rounds, with round t in bits
``[8t+7:8t]``, and all eight rounds of a base check or base variable are
processed in the same cycle.

Check numbering
~~~~~~~~~~~~~~~

Base check c is processed by check lane k = c mod 6 at address a = c div 6,
so the check phase takes 24 cycles on 6 lanes of 8 check-node units. The
edge memories have one bank per (lane k, slot s), 48 banks of 24 words.

Variable numbering
~~~~~~~~~~~~~~~~~~

The variable side has 12 positions (8 data lanes and 4 measurement lanes) of
8 rounds, so 96 variable-node units, over 36 variable cycles b = 0..35.

.. list-table::
   :header-rows: 1

   * - Position j
     - Variable in cycle b
     - Edges
   * - 0 to 3 (left data lanes)
     - qubit q = 4b + j
     - ports 0, 1, 2 on slots 0, 1, 2
   * - 4 to 7 (right data lanes)
     - qubit q = n/2 + 4b + (j - 4), where n is the code's qubit count
     - ports 0, 1, 2 on slots 3, 4, 5
   * - 8 to 11 (measurement lanes)
     - measurement of check c = 4b + (j - 8)
     - slot 6 of check (c, t) and slot 7 of check (c, t+1)

A position outside the code (q >= n/2 within its block, or c >= m) is
padding. For the full-size code n = 288 and m = 144 every position is real.
A code must have n divisible by 8, m divisible by 4, m <= 144 and
n <= 288.

Port p of a data position reads and writes the bank (k, s) and address a of
its check, where s is the slot of that port and (k, a) come from the
schedule. The schedule must select each bank at most once per variable cycle
and must cover every (lane, slot, address) word of slots 0 to 5 exactly
once over the 36 cycles. A port marked unused belongs to a real variable of
degree under 3 or to a padding variable. It reads a zero message, writes a
pinned +infinity into its word and contributes nothing to the parity check.
Its word belongs to a padding check or to an empty slot of a real check of
weight under 6, and either way its +infinity only contributes a sign of +
to that check.

Schedule row
~~~~~~~~~~~~

The schedule of a code is 36 rows of 256 bits, one per variable cycle.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - ``[9i+8:9i]`` for i = 3j + p, j = 0..7, p = 0..2
     - port p of data position j: ``[8]`` used, ``[7:5]`` check lane 0 to 5,
       ``[4:0]`` address 0 to 23
   * - ``[217+2j:216+2j]`` for j = 0..11
     - variable type of position j, which selects one of the class's four
       priors
   * - ``[255:240]``
     - reserved, written as 0

An unused port's lane and address fields still name the word it writes.

Engine
------

Memories
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Memory
     - Organisation
     - Macros
   * - V2C edge memory (``hb_emem``)
     - 48 banks (6 lanes x 8 slots) of 24 words x 64 bits
     - 48 x 1P 64x64
   * - C2V edge memory (``hb_emem``)
     - same
     - 48 x 1P 64x64
   * - marginal memory (``hb_vnu``)
     - 12 lanes x 36 words x 64 bits, a read copy and a write copy
     - 24 x 1P 64x64
   * - schedule cache (``hb_emem``)
     - 8 slots (one per class copy) of 36 rows of 256 bits
     - 32 x 1P 64x64, four per slot
   * - decision memory (``hb_relay``)
     - four regions of 36 words of 96 bits
     - 2 x 1P 256x48
   * - syndrome and two parity accumulators (``hb_relay``)
     - 3 x 1,152 bits
     - flops
   * - code memory (``hb_vnu_soft``)
     - 36 rows of 4 measurement lanes x 8 rounds x 4 bits
     - flops

Every macro output is registered before any network, select or arithmetic,
because the 64x64 macro gives read data 5.2 ns after the clock at the slow
corner. The schedule cache therefore registers the output of every slot and
picks the window's slot after those flops. Each phase reads one edge memory
and writes the other, so no bank is read and written in one cycle.

The code memory holds the readout code of every measurement variable of a
soft window in the engine numbering. Row b, lane l, round t (bits
``[4(8l+t)+3:4(8l+t)]`` of the row) is the code of measurement (4b + l, t).
The wide port writes it one window round at a time, which is a column of
every row, so it is built from flops and the transposition is done by the
wiring of the write. Its flops have no reset. A hard window never reads
them, and a soft window is started or resumed only after all eight rounds
have been written (see Wide context port).

Check-node update
~~~~~~~~~~~~~~~~~

A check-node unit takes the 8 V2C messages of one check in one round, x_0 to
x_7, and its syndrome bit s. Let the finite inputs be those with exn 00 or
01, with magnitude ``|x_i|`` (0 for the zero tag).

1. The sign total is S = s XOR (XOR of all 8 sign bits), infinite inputs
   included.
2. min1 is the smallest finite magnitude and i1 the lowest index that holds
   it. min2 is the smallest finite magnitude among the other inputs. Either
   is "none" where no such input exists.
3. The correction is corr = G(min1 + min2) - G(min2 - min1) when both exist,
   and 0 otherwise, so corr is between -3 and 0.
4. Output i takes base = min2 if i = i1, and min1 otherwise. If base is
   "none" the output is infinite with sign S XOR sign(x_i). Otherwise its
   magnitude is max(0, min(31, base + corr - offset)) with sign
   S XOR sign(x_i), written canonically (a zero magnitude gives the zero
   tag).

An invalid input raises the integrity error. The outputs of that check are
then undefined, and the window is aborted (see Errors).

Variable-node update
~~~~~~~~~~~~~~~~~~~~

A variable-node unit handles one variable in one round. A data variable has
three edges (ports 0 to 2), a measurement variable two (e0 to check (c, t)
on slot 6 and e1 to check (c, t+1) on slot 7), and measurement (c, 7) has
only e0, so its e1 input is taken as 0 and its e1 output is dropped.

The prior L0 is the class prior of the position's type. In a soft window
(WIN0 bit 52 set) a measurement variable (c, t) whose type prior is finite
takes instead entry code(c, t) of the window's soft table. A type prior that
is infinite (a padding or pinned position) is kept whatever the code. Then,
for a measurement variable in a round whose erasure flag is set, a finite L0
is replaced by 0 (the zero tag). An infinite L0 is never replaced, so a soft
entry that is infinite stays infinite in an erased round.

For example, with a measurement type prior of 0.02 and code(5, 3) = 9, the
measurement (5, 3) of a soft window takes soft entry 9, the one of check 5
in round 3 of a hard window takes the type prior, and a padding check's
measurement keeps its pinned +infinity in both. Every later rule, the
decision of a pinned variable and the decision weight included, uses this
per-variable L0.

Pinned variable (L0 infinite):
  every V2C output is infinite with the sign of L0, the decision is the sign
  of L0, and the marginal written is 127 for + and -128 for -.

Other variables, with every value in LSB as a signed integer:

1. Mixed prior. With M_prev the marginal from the read copy and gamma the
   variable's memory strength, d = M_prev - L0 and
   lam = L0 + ((gamma * d + 16) >>> 5), where ``>>>`` is an arithmetic
   shift, so the product is rounded half up. In the initial pass of the first
   leg M_prev is taken as L0, so lam = L0.
2. Marginal. M = lam + the sum of the C2V inputs, where a finite C2V counts
   as its value, an infinite C2V as +31 or -31 by its sign, and the input of
   an unused port or a forced-zero initial pass as 0. M is kept at full
   width (it lies within -347 to 347).
3. V2C on each used edge: v = M - C2V of that edge, where an infinite C2V
   again counts as +31 or -31 by its sign, limited to -31..31, and written
   canonically.
4. Decision: 1 (flipped) when M < 0.
5. Marginal written: M limited to -128..127.

Memory strengths. Leg 0 uses the class's gamma0 for every variable. Leg
r >= 1 gives each variable the entry of the class's 16-entry gamma table
selected by a stateless hash, so a resumed window draws exactly the same
strengths.

* The leg key K is the 32-bit value obtained from
  k = seed XOR {window sequence[15:0], leg[7:0], 8'hA5} by three rounds of
  ``k ^= k << 13; k ^= k >> 17; k ^= k << 5`` (all modulo 2^32).
* For the variable of position j in cycle b and round t, v = (12b + j) * 8 + t
  (12 bits), and the index is
  ``P(v[3:0] ^ K[3:0]) ^ P(v[7:4] ^ K[7:4]) ^ P(v[11:8] ^ K[11:8]) ^ K[15:12]``,
  where P is the 4-bit S-box (0xC, 0x5, 0x6, 0xB, 0x9, 0x0, 0xA, 0xD, 0x3,
  0xE, 0xF, 0x8, 0x4, 0x7, 0x1, 0x2) indexed by its input.

Flooding iteration
~~~~~~~~~~~~~~~~~~

An iteration is a check phase followed by a variable phase, and a phase
starts only when the previous one has written its last word.

*Check phase.* In issue cycle a = 0..23 every check lane k reads its 8 V2C
banks at address a. Bank (k, s) feeds slot s of lane k without a network.
The 48 check-node units take the 8 rounds of the 6 checks and write the C2V
words back to the C2V banks at address a.

*Variable phase.* In issue cycle b = 0..35 each used data port reads the C2V
bank that its schedule field names, each measurement lane reads banks (k, 6)
and (k, 7) of its check at the check's address, and each variable-node unit
applies the update above. The read network is, per data slot, a selection of
one of 6 lanes for each of the 4 ports on that slot. The write network is,
per bank, a selection of one of the 4 ports of its slot. A measurement lane
needs only a round shift between slots 6 and 7. Its e1 input in round t is
byte t+1 of the slot-7 word, and the slot-7 word it writes holds in byte t
the e1 output of round t-1, with a pinned +infinity in byte 0.

*Budget.* 24 and 36 issue cycles leave 12 cycles for the fill and drain of
both pipelines. The engine pipeline fixes these latencies (in
``hb_defs.vh``): the check-node array takes ``HB_CNU_LAT`` cycles from its
registered V2C input to its registered C2V output, the variable phase
presents C2V words to the variable-node array ``HB_VAR_RD_LAT`` cycles after
issue, and the variable-node array takes ``HB_VNU_LAT`` cycles. With the
macro read and write cycles a full iteration takes 70 cycles: 28 for the
check phase and 42 for the variable phase.

The soft priors fit inside the variable phase's read latency, so a soft
window has the same 70-cycle iteration as a hard one. The code row of cycle
b is selected from the code memory in the cycle after issue and registered,
the 4-bit codes are looked up in the soft table and erased in the next cycle
and registered again, and the finite-type select sits in front of the node
array as the C2V words arrive.

Legs, scans and stopping
~~~~~~~~~~~~~~~~~~~~~~~~

A window runs in legs. A leg starts with an initial pass, which is the
variable phase with every C2V input forced to zero, so that each V2C word
becomes the mixed prior.

* In the first leg the initial pass takes M_prev = L0. It writes every V2C
  word, every marginal (lam = L0, into the write copy) and a decision, which
  is scanned like any other decision pass. Together with the first check
  phase it overwrites all engine memory that the previous window used.
* A later leg's initial pass writes only the V2C words. It keeps the
  previous leg's final marginals unchanged in the read copy, so the first
  iteration mixes against exactly those, and it writes no decision and is
  not scanned.

Every variable phase that writes marginals writes the write copy, and the
two copies swap roles after it.

The relay checks every decision pass. The decision of a pass is written to
one of two scratch regions of the decision memory, and every used V2C write
XORs the variable's 8 decision bits into one of two parity accumulators, at
the (lane, address) of the check the edge belongs to. Passes alternate
between the two scratch regions and accumulators. An accumulator is preset
to the syndrome. The weight of the decision, the sum of ``|L0|`` over
flipped variables (with 64 for an infinite L0 and 0 for the zero tag, and L0
taken per variable after the soft and erasure replacements), and a flag that
any variable is flipped, are accumulated during the pass.

During the next phase (a check phase, or the next leg's initial pass) the
relay scans that accumulator, one address of 48 bits per cycle, counts the
unsatisfied checks and presets it again. At a window end, a truncation or
a context save, the last pass is scanned first. When a scan ends, the
relay applies the stop rules in this order.

.. list-table::
   :header-rows: 1

   * - Condition after a scan
     - Action
   * - no unsatisfied check and no variable flipped
     - the window ends converged with a zero correction, whatever S
   * - no unsatisfied check
     - A solution. It becomes the best solution if none is kept or its
       weight is below the best one's (ties keep the earlier). The solution
       count goes up, and if it reaches S the window ends converged,
       otherwise the leg ends.
   * - otherwise, unsatisfied count below the best unconverged count
     - it becomes the best unconverged decision (ties keep the earlier)
   * - the window reached its cap
     - The window ends. Without a solution the best unconverged decision is
       committed with the unconverged flag, and with at least one solution
       the best solution is committed converged.
   * - the leg reached its length
     - the next leg starts

Promotion swaps region pointers and never copies. The all-zero decision
counts as one solution. The initial pass is iteration 0 of its leg and is not
counted against the cap. An iteration is complete when its variable phase
has written its last word, and the iteration count of a window is the number
of complete iterations over all legs when the window ends. A phase that runs
beside a scan which ends the window or the leg is abandoned and not counted.
A leg length L means L iterations after the leg's initial pass. The legs
count of a window is the number of legs whose initial pass was completed, so
an initial pass abandoned because the window ended is not counted. The rows
above apply to the scan of each pass in turn, so a solution found on the last
iteration of a leg or at the cap is kept. A window whose leg-0 initial pass
is all zero and satisfies the syndrome ends with an iteration count of 0.

Window budget
~~~~~~~~~~~~~

Load takes at most 200 cycles (events and parameters, since the schedule is
already in the engine's cache), an initial pass at most 43 cycles per leg,
and the final scan and hand-over to commit at most 64 cycles. At the
200-iteration cap with legs of 8 a window takes at most 200 x 72 + 25 x 43 +
264 = 15,739 cycles on a free engine, inside the 16,000-cycle deadline at
the minimum round period.

The 43 cycles of an initial pass are counted from the end of the phase
before it, or from the start or resume pulse. The pass itself is a
42-cycle variable phase. A later leg's pass that follows the leg's last
variable pass starts one cycle late, after the marginal swap, because the
variable-node array reads the read copy in its issue cycle. The first
leg's pass and a resumed leg's pass take 42 cycles. The scheduler charges
43 for every leg, so it overcharges those by one cycle.

Engine access port
~~~~~~~~~~~~~~~~~~

The engine's state output reads idle, running, done or stopped, and its done
output pulses once in the cycle a window ends and the state turns to done. A
stop or an abort gives no done pulse. The iteration tick follows the end of
each variable pass by one cycle. An abort taken at the end of a variable pass
turns the state to idle in the cycle of that tick, and the scheduler still
charges the iteration.

The shared units reach an engine through three ports. The 64-bit access
port carries a window's events and parameters, the relay state words and
the reads of the committed decision. The wide context port moves a context
in and out, one variable cycle per clock. The schedule cache port takes the
code tables' broadcast of schedule rows. A read on the access port or the
wide port is taken while the engine is done or stopped and returns a fixed
number of cycles later (``HB_EACC_RD_LAT`` and ``HB_ECX_RD_LAT``, both 3). In
any other state it returns zero. A write is taken while the engine is idle.

.. list-table::
   :header-rows: 1

   * - Address
     - Access
     - Content
   * - 0x0A0 + a
     - write
     - syndrome of address a: bit 8k + t is check (6a + k, t)
   * - 0x0C0
     - write
     - WIN0: ``[3:0]`` stream, ``[15:8]`` epoch, ``[31:16]`` window sequence,
       ``[39:32]`` cap, ``[42:40]`` S, ``[50:48]`` copy id, ``[52]`` soft
       window, ``[63:56]`` erasure flags of rounds 0 to 7
   * - 0x0C1
     - write
     - WIN1: ``[31:0]`` seed
   * - 0x0C2
     - write
     - CLS0: ``[9i+8:9i]`` prior of type i, ``[39:36]`` offset, ``[45:40]``
       gamma0, ``[54:48]`` leg length
   * - 0x0C3, 0x0C4
     - write
     - CLS1 and CLS2: gamma table entries 0 to 7 and 8 to 15, entry e in bits
       ``[8(e mod 8)+5:8(e mod 8)]``
   * - 0x0C5 to 0x0C7
     - write
     - SOFT0 to SOFT2: the soft table, 9-bit prior of entry e (0 to 15) in bits
       ``[9(e mod 7)+8:9(e mod 7)]`` of word e div 7, so SOFT2 holds entries
       14 and 15 only. Other bits are ignored.
   * - 0x500 + 2b + h
     - read
     - the committed decision, word b, half h (positions 6h to 6h+5,
       position j round t in bit 8(j - 6h) + t)
   * - 0x580 + i
     - read, write
     - relay state for a context save, four words
   * - 0x5C0 + b
     - read
     - the committed decision of rounds 0 to 3, packed: position j in round t
       in bit 4 j + t

The committed decision is the best solution when one is kept, else the best
unconverged decision. The access port takes a read and a write in the same
cycle, since the two have their own address.

The syndrome, WIN0, WIN1, CLS0 to CLS2 and SOFT0 to SOFT2 words are also
taken while the engine is stopped, so that the next window's load can run
beside the save of the stopped one. None of them is part of a context, and the marginals, the
kept decisions, the relay state words and the result do not change while the
engine is done or stopped. ``eng_win`` shows the new WIN0 once it is
written, so the context manager keeps its own copy of the saved window's
WIN0, WIN1 and result. A start of the new window is taken only after the
release of the stopped one.

Wide context port
~~~~~~~~~~~~~~~~~

The wide port takes one request per cycle, with no stall. A row is 768
bits.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Content
   * - ``eng_cx_wr_valid``
     - 1
     - a row is written in this cycle
   * - ``eng_cx_wr_row``
     - 8
     - row number, from the table below
   * - ``eng_cx_wr_data``
     - 768
     - the row
   * - ``eng_cx_rd_valid``
     - 1
     - a row is read in this cycle
   * - ``eng_cx_rd_row``
     - 8
     - row number
   * - ``eng_cx_rd_data_valid``
     - 1
     - read data of the request ``HB_ECX_RD_LAT`` cycles earlier
   * - ``eng_cx_rd_data``
     - 768
     - the row read, zero in every other cycle

.. list-table::
   :header-rows: 1

   * - Row
     - Content
   * - 0x00 + b
     - marginals of variable cycle b (0 to 35), read copy: lane l in bits
       ``[64l+63:64l]``, round t of the lane in bits ``[8t+7:8t]`` of its word
   * - 0x40 + b
     - row b of the best solution: position j round t in bit 8j + t of
       ``[95:0]``
   * - 0x80 + b
     - row b of the best unconverged decision, in the same layout
   * - 0xC0 + t
     - write only: the codes of window round t (0 to 7) of a soft window,
       check c's code in bits ``[4c+3:4c]``, bits above 575 ignored

Bits above 95 of a decision row read as zero and are ignored on a write.
A code row is written while the engine is idle or stopped, because the codes
are not part of a context and the next window's load may write them beside
the save of the stopped one. A read of a code row returns zero. A soft window
may be started or resumed only when all eight code rows and the three SOFT
words have been written since the engine's previous start or resume, and the
engine checker asserts this.

A read and a write of the marginals reach all twelve lanes of the marginal
memory in one cycle, and a decision row reaches both halves of the decision
memory. The two context ports share the decision memory's single port, so
they must not read it in the same cycle. The context manager reads only
stopped engines through the wide port and the commit unit only done ones
through the access port, so they never meet.

A save reads, in this order, marginal rows 0 to 35 and rows 0 to 35 of the
kept decision that can still be committed, one row per cycle, and the four
relay state words through the access port beside the first rows. That
decision is the best solution when the result's unconverged bit is clear,
else the best unconverged decision. Once a solution is kept, the best
unconverged decision can never be committed, so it is left out. A save
issues 72 row requests in 72 cycles and its last row returns 3 cycles after
its request, so it holds the engine's ports for 75 cycles.

A restore writes the same 72 rows in the same order into an idle engine,
beside the load of the window's events and parameters and the four relay
state words on the access port, and then pulses resume. The engine does not
care in which order these writes come, so the 33 access-port words fit
beside the 72 rows and a restore takes 72 cycles of writes. The kept decision
that is not restored holds stale words, which is harmless because the relay
state words say it is not kept or can no longer be committed.

No code is saved. A restore of a soft window writes its eight code rows and
the three SOFT words again, read from the code ring and the class copy like
those of a new load, so the resumed window looks up exactly the priors it
had before the stop and stays bit-identical.

Schedule cache
~~~~~~~~~~~~~~

Every engine holds the schedules of all eight class copies, one slot per
copy, and reads the slot of the window's copy (WIN0 ``[50:48]``). The code
tables write a copy's 144 words into the slot of that copy in every engine
at once, word j of row b being bits ``[64j+63:64j]`` of the row (table word
4b + j).

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Content
   * - ``eng_sc_wr_valid``
     - 1
     - a schedule word is written in this cycle
   * - ``eng_sc_wr_copy``
     - 3
     - copy id, which selects the slot
   * - ``eng_sc_wr_row``
     - 6
     - row b, 0 to 35
   * - ``eng_sc_wr_word``
     - 2
     - word j of the row, 0 to 3
   * - ``eng_sc_wr_data``
     - 64
     - the word

The engine reads the slot that WIN0 names, and WIN0 cannot change while the
window runs, so a window reads the slot chosen at its start or resume until
it ends. A broadcast must never write the slot of the window that an engine
holds (running, done or stopped). The code tables ensure this, as described
under Code tables. Each slot has its own macros, so a broadcast into one slot
never delays a read of another.

While no phase runs, the engine prefetches rows 0 and 1 of the slot that
WIN0 names, so every variable phase issues row 0 in its first cycle. A WIN0
write that changes the copy id, or a broadcast into the prefetched slot,
drops the prefetch, and it is ready again for a start pulsed 5 or more
cycles after that WIN0 write. The context manager writes WIN0 early enough
for this. A window started sooner issues its first initial pass 2 cycles
late.

Shared units
------------

Ingest
~~~~~~

Each round is one AXI4-Stream packet. Ingest keeps each stream's previous
raw syndrome, writes the detection events into the stream's 16-round ring in
the syndrome SRAM and marks a window ready every 4 rounds once 8 are
present. Window w of a stream covers rounds 4w to 4w+7 of its sequence since
enable. A gap of 1 to 4 rounds marks the skipped rounds missing. A missing
round's previous raw syndrome stands in, so its events are zero, and its
erasure flag is set. Ingest never back-pressures the shared input for one
stream's reason.

Code ring
^^^^^^^^^

A soft stream's confidence codes are kept in a code ring beside the event
ring. It has the same slots (stream, round mod 16), and the same stored and
missing flags, so release, the epoch tag and the owner check work for codes
exactly as for events. The ring is nine single-port 256x64 banks behind
``hb_ram_1p``. Bank j holds confidence word j (the codes of checks 16j to
16j+15) at address 16 stream + slot, so one bank cycle reads or writes a
whole round. Three 1024x64 banks would save 0.05 mm2 of the 0.84 mm2 but need
three cycles per round.

The parser stages the confidence words of a packet in flops as they arrive,
with the codes of checks at or above m cleared. When the packet is accepted
the whole round is written into the nine banks in one cycle, two cycles
after the accept, and a dropped packet leaves the banks untouched. A missing
round of a gap is not written. Its slot is stored and marked missing like
its events, so a read of it passes the tag check and returns zero codes.
Hard streams never write the code ring, and their input and event ring
timing does not depend on it.

``hb_ctx`` reads a whole round per request on the code port, which mirrors
the syndrome read port.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``code_rd_valid``, ``code_rd_ready``
     - in, out
     - request handshake
   * - ``code_rd_stream[3:0]``, ``code_rd_epoch[7:0]``, ``code_rd_slot[3:0]``
     - in
     - owner and ring slot of the round
   * - ``code_rsp_valid``
     - out
     - answer, exactly ``HB_CODE_RD_LAT`` = 3 cycles after the request is taken
   * - ``code_rsp_data[575:0]``
     - out
     - code of check c in bits ``[4c+3:4c]``, zero for checks in words at or
       above ceil(m/16) and for a missing round
   * - ``code_rsp_tag_err``
     - out
     - the slot was not stored or the epoch was not the stream's when the
       request was taken, with the data all zero

The port takes a request in every cycle except the one after a soft packet's
accept, so that a read never meets the round's write at the banks. A soft
packet is at least 3 beats long (the header, one syndrome beat and one
confidence beat) and 13 at full size, and soft accepts are at least that
many cycles apart. With requests offered in every cycle and the input
saturated at one beat per cycle by soft packets of B beats, at most
ceil(L/B) of any L cycles refuse a request, so R reads are all taken within
the smallest L with L - ceil(L/B) >= R, and the last answer comes 3 cycles
after the last read is taken. Counting the first request's cycle as 0:

.. list-table::
   :header-rows: 1

   * - Case
     - Reads
     - Last answer, full-size soft packets (B = 13)
     - Last answer, shortest soft packets (B = 3)
   * - one soft load, no input
     - 8
     - cycle 10
     - cycle 10
   * - one soft load, saturated input
     - 8
     - cycle 11 (L = 9)
     - cycle 14 (L = 12)
   * - four soft loads together, saturated input
     - 32
     - cycle 37 (L = 35)
     - cycle 50 (L = 48)

A soft load alone so gets its codes well inside a save alone (80 cycles),
and four soft loads together get theirs in about a quarter of the load
allowance, in parallel with their syndrome reads, which the code port does
not touch.

Code tables
~~~~~~~~~~~

Four code classes have an active and a shadow copy each, eight copies in all,
copy id = 2 x class + index. A copy holds the class sizes (m, n), the
schedule, the four priors, the leg length, gamma0, the gamma table, the
check offset and the 16-entry soft prior table. The host writes the shadow
copy, then commits it. The commit
check refuses a schedule with two ports (used or not) on one bank in one
cycle, a lane above 5, an address above 23, or any (lane, slot, address) word
of slots 0 to 5 covered other than exactly once by the 864 port fields. A
commit that changes the graph (m, n, schedule or types) of a class that an
enabled stream selects is refused. Parameters and priors may change at any
time and apply to windows dispatched after the commit. The soft prior table
is a parameter in this sense.

Each copy has a mask of the streams whose windows reference it (dispatched
and not yet committed). A host write to a copy with a non-empty mask is
refused.

The code tables keep the slots of the engines' schedule caches current with
a broadcast. A copy is kept in the code tables in the engine's formats, as
table words 0 to 143 for the schedule rows (row b word j at 4b + j), 144
to 146 for CLS0 to CLS2 and 147 to 149 for SOFT0 to SOFT2. Each copy has a cached bit, which reset clears and
every accepted host write to the copy clears. When the check of a commit
passes and the committed copy's cached bit is clear, the code tables read
the copy's 144 schedule words in table order and send each word to all four
engines at once. The copy becomes active, and its cached bit is set, at the
end of the cycle that carries its last word. A copy whose cached bit is set
becomes active right after its check. So the engines always hold the
schedule of every active copy, and a load reads only the class words from
the code tables.

A broadcast never writes a slot that an engine is using. A copy with a clear
cached bit was written by the host while no window referenced it, and since
then no window can have taken it, because new windows only take the active
copy. For example, after the host rewrites the shadow copy of class 1
(copy 3) and commits it, the engines receive copy 3's schedule while their
windows still run on copy 2, and windows dispatched after the commit use
copy 3.

The schedule words live in the code table SRAM and everything else in
flops. A load's read of any table word is answered two cycles after the
request, because loads have strict priority on the SRAM. The soft prior
table of every copy is a bank of 8 x 16 flops of 9 bits (``hb_ctab_soft``).
A ``SOFT_PRIOR`` write goes through the same binary32 converter and the
same refusals as a ``PRIOR`` write, and the converted prior is written into
the shadow copy's entry. The three SOFT words pack seven entries each.

.. list-table::
   :header-rows: 1

   * - Table word
     - Access word
     - Entries
   * - 147
     - SOFT0
     - entry e = 0..6 in bits ``[9e+8:9e]``
   * - 148
     - SOFT1
     - entry e = 7..13 in bits ``[9(e-7)+8:9(e-7)]``
   * - 149
     - SOFT2
     - entries 14 and 15 in bits ``[8:0]`` and ``[17:9]``

Unused bits read 0. A hard window's load does not read these words, and a
soft window's load writes them to the engine's SOFT0 to SOFT2 access words
beside the class words.

.. list-table::
   :header-rows: 1

   * - Output of ``hb_ctab``
     - Width
     - Meaning
   * - ``ctab_sc_wr_valid``
     - 1
     - one schedule word this cycle
   * - ``ctab_sc_wr_copy``
     - 3
     - copy id, the engines' cache slot
   * - ``ctab_sc_wr_row``
     - 6
     - schedule row b, 0 to 35
   * - ``ctab_sc_wr_word``
     - 2
     - word j of the row, bits ``[64j+63:64j]``
   * - ``ctab_sc_wr_data``
     - 64
     - the word

The broadcast outputs leave from flops, one word per cycle with no
backpressure, in the order row 0 word 0, row 0 word 1, and so on.

The schedules sit in one single-port 2048x64 SRAM, 256 words per copy. Its
port serves the commit's check pass or its broadcast (which never run
together) ahead of the host, which is held while a commit runs. The table
read port of the context manager (``tab_rd``) never stalls. Every read is
answered exactly two cycles after its request, and the class words come from
flops without using the SRAM. A load therefore never waits for a commit.

A commit keeps the class busy for 724 cycles from the cycle after its
request is taken, or 871 cycles when it broadcasts. The check pass issues
720 reads, one per cycle, and ends 3 cycles after its last read. The
broadcast issues 144 reads and its last word leaves 3 cycles after its last
read.

Scheduler
~~~~~~~~~

The scheduler keeps up to three ready windows per stream. The head window of
a stream is waiting, loading, running on an engine, saving, preempted (its
context is in the context memory) or committing. A stream has at most one
window in the engines, since its next window needs this window's carry.

The deadline of a window is its ready time plus 4 round periods. The ready
time is the cycle in which the round that completes the window is written
into the ring. Ingest announces a ready window two cycles later, and the
second window of a packet with a gap three cycles later, and gives the lag
with it, so that both windows made ready by one packet with a gap get exact
deadlines. A window is late when it is committed in a cycle after
its deadline.

The scheduler keeps each stream's present time plus four periods in a
register, so an announcement only selects its stream's sum and subtracts the
lag before the deadline enters the queue. This keeps the period sum off the
path from the announcement ports into the queue entries. The deadline so
uses the period as it read in the cycle before the announcement, and a
window ready after a ``PERIOD`` write always takes the new period.

Ingest forms an announcement from the stream's enable in the cycle before
the announcement shows. A disable that takes effect in that cycle therefore
meets an announcement of its stream in the first cycle in which the stream
reads disabled, and never later. The scheduler takes an announcement only
while its stream is enabled and has no disable pulse, so it drops this one.
The window is never dispatched and leaves no frame, as for any window that
waits at a disable.

Deficit and balance
^^^^^^^^^^^^^^^^^^^

Each stream has a signed deficit D and a signed balance B, both in
iterations, held within -2048 to 2047 and set to 0 at enable. D decides
which streams are within their share when windows are dispatched. B tracks
the same share over the stream's recent windows and is used only to rank and
protect running windows when an engine has to be stopped.

A stream is backlogged while it is enabled, not halted and has a window in
any state, committing included, and also in the 4 cycles after the cycle in
which its last window is committed (``HB_SCHED_LINGER``). When that window
was truncated, the stream stays backlogged until 256 cycles after its
deadline (``HB_SCHED_TRUNC_LINGER``), or 4 cycles after the commit if that
is later. The deadline guard commits such a window early, and the stream's
next window becomes ready at about that deadline, once ingest has written
its last round. Ring reads win three of every four syndrome SRAM cycles
that an input beat also wants, so when all sixteen streams send a hard
round of the full-size code at once, the last of the sixteen packets of
four beats can land up to 16 x 4 x 3 = 192 cycles later than it would with
no reads, and its window is announced 2 or 3 cycles after that. Soft rounds
have more beats, so a burst of them can land later than the linger covers.
A window that becomes ready while its predecessor commits, or within those
cycles, so finds its stream still backlogged, and credit is never forfeited
between two windows of one stream (Shares under saturation shows what a cut
there does). A stream that has no further window after a truncated window
keeps its credit for those 256 cycles and loses it after them. A stream is
active when it is backlogged and its head window can be dispatched or is
loading, running or saving.

A top-up happens in every cycle in which at least one stream is active and
no active stream has D > 0. A top-up also happens in a cycle in which an
engine runs a window of a stream with D <= 0, the head of at least one
active stream is waiting or preempted, and none of those waiting streams
has D > 0 (see Shares under saturation). Only active streams decide it, so
a stream that cannot use its credit (its head committing behind a full
output bank, for example) never holds the other streams back.

Both values change once per cycle, and the new values hold from the next
cycle. With k the iterations that the engines completed for the stream's
window in the cycle and c = Q x w when the cycle has a top-up and the stream
is enabled and not halted (c = 0 otherwise):

* D becomes D + c - k, cut to at most 0 when the stream was not backlogged
  in the cycle, and then held within -2048 to 2047;
* B becomes B + c - k, held within -2048 to 2047.

A stream that becomes backlogged with D = 0 (it was not backlogged in the
cycle before) also gets c = Q x w in that cycle when it is enabled and not
halted, with or without a top-up, and never more than Q x w in one cycle. A
window of a stream back from an idle spell so has credit two cycles after
it is announced and can ask for a stop at once, instead of waiting up to
about 180 cycles for the next top-up.

Q is the quantum of 2 iterations (``HB_SCHED_QUANTUM``, see below) and w
the stream's weight. The status used (backlogged, enabled, halted, weight,
the head's state and whether an engine runs) is that of the cycle itself,
which port events of earlier cycles have set. A stream that is idle so never
banks credit in D, and it repays a debt at its weighted rate, as it would
have done backlogged. Its
balance keeps growing while it is idle, so a stream that uses little of its
share carries a large B, and one that takes engine time whenever it can (a
stream fed never-converging windows) a small or negative B.

For the second top-up condition, an engine that enters RUNNING in cycle t
counts as running from cycle t + 1, and a head that has been offered an
engine counts as waiting up to the cycle in which the context manager takes
the offer.

A stream is eligible when it is backlogged and D > 0, and over its share
when D <= 0. The weight register is sampled at each dispatch of the
stream's window (a new window or a resume) and at each commit of its
window, and the sampled weight is used for the stream's top-ups until the
next of these, so a weight written between two windows applies from the
commit or the dispatch that follows the write, whichever comes first.
Before the first dispatch after enable the register value is used.

Class, seed, S and cap, unlike the weight, apply from the next new window
only. A resume keeps the copy and the parameters that its WIN0 and WIN1
words name, so it stays bit-identical to an uninterrupted run.

The quantum sets how much credit a top-up hands out. A small quantum spreads
each stream's credit over many short turns, which brings every stream's
share in a fixed interval closer to its weighted share, but it costs more
stops, saves and restores. We chose Q = 2 from a study on the scheduler
model of the fairness run at quanta of 1, 2, 4 and 8, made before the
deadline guard and the second top-up condition. The test plan (section Long
runs) gives the study rerun on the present rules, with the ingest's port
in the model and the dispatch limit three cycles behind the ranks. No
quantum brings any weight within 3% in every interval. In the rerun Q = 1
has smaller worst deviations than Q = 2 at weights 4 and 8 and larger ones
at weights 1 and 2, for 13.4% of the engine time on saves and restores
instead of 10.2%, and Q = 4 is better only at weight 1. Q has not been
changed since that rerun. Note that a small quantum also keeps D
small, so the latest start below protects only the iterations that a
stream has been credited, a few per top-up.

Latest start
^^^^^^^^^^^^

For a waiting or preempted window of an eligible stream let N = min(cap -
done, D), where done is the number of iterations the window has completed.
Its latest start is

    LS = deadline - (70 N + 43 ceil(N / 8) + 1088)

in cycles. 70 is the engine's iteration time and 43 its longest initial
pass (see Window budget), and a
window with legs of at least 8 needs at most ceil(N / 8) initial passes for
N iterations (computed as (N + 7) shifted right by 3). The constant 1088
(``HB_SCHED_FIXED_COST``) covers what an urgent window may wait for beyond
its own iterations when the engines it may stop run legs of 8 (see
Isolation below):

* the victim's leg and scan, 43 + 8 x 70 + 24 = 627 cycles;
* the victim's save at its arbitration bound of 356 cycles (see Cycle
  counts), beside which the new window is loaded within its own bound of
  206, and the start one cycle after the release, 357 cycles;
* the final scan and hand-over to commit, 24 + 64 = 88 cycles;
* 16 cycles for the scheduler's own decisions: 4 from the latest start to
  the stop request, and at most 5 from the stopped state to the dispatch
  offer.

The deadline guard below adds nothing to this cost. A truncation requested
at the running truncation point ends the window at the end of the iteration
in progress, so a window whose last iteration ends by 88 cycles before its
deadline still completes it.

The window is urgent from the cycle in which the time reaches LS. The
scheduler computes the cost term in two registered stages, so the LS it
compares with the time in cycle t uses N as it was in cycle t - 3, and a
stream that becomes eligible in cycle t can be urgent from cycle t + 3 on.
A window has an N only while it is a waiting or preempted head, and the
scheduler registers the head's state before those two stages. A window that
starts to wait in cycle t (it is announced into an empty queue, the window
ahead of it leaves, its load is aborted, or its save ends with
``save_done_valid``) so can be urgent from cycle t + 4 on, and until then it
is dispatched in the class of its stream. For example, a window of an
eligible stream whose save ends in cycle 100 is still in the second class in
cycle 103, so an urgent window with a later deadline takes a free engine
ahead of it in that cycle.
A window at the cap of 200 with N = 200 has LS = ready time - 163, so a
window that needs the cap no longer fits behind a victim whose save runs
to its bound.

A window is within its stream's share when its stream is eligible at its
ready time and the window needs at most N iterations with LS at or after its
ready time. Such a window finishes by its deadline as long as no more than
four urgent windows compete for the engines at once and the windows it may
have to stop run legs of 8. With the small quantum above, N at the ready
time is only a few iterations, so the guarantee covers short windows, and a
window that needs more relies on the protection of running windows and on
the order of dispatch.

Dispatch
^^^^^^^^

A window can be dispatched when it is the head of an enabled stream that is
not halted, it is waiting or preempted, and the time has not passed its
dispatch limit (see Deadline guard). A
window that becomes the head in cycle t (it is announced while its stream has
no window, or the window ahead of it leaves) can be dispatched from cycle
t + 2, because the scheduler checks the limit of the registered head, and
until then it does not make its stream active. The scheduler dispatches in
three classes: urgent windows first, then windows of eligible streams, then
any other window, so that an engine never stays idle while a window can be
dispatched. Within the first two classes the earliest deadline wins, and the
lowest stream number on ties. Within the third class
the stream with the largest D (the smallest debt) wins, then the earliest
deadline and the lowest stream number, so that engines that no eligible
window can take go first to the streams furthest below their share.

The window goes to the lowest idle engine. When no engine is idle, a new
window may go to the lowest engine whose window is being saved and that has
no other window loading beside its save. The context manager then loads the
new window while the save reads the stopped engine, and starts it the cycle
after the save has released the engine. A preempted window waits for an
idle engine, since its restore could start only at the release anyway. It is
restored into whichever engine it is given, not necessarily the one that ran
it. An offer stands until the context manager takes it, so a window offered
in the last cycle before its limit can be taken after it. The offer is
registered, so a window picked in the last cycle of its limit is offered in
the next cycle and is treated the same way. Its truncation points still
apply from then on.

An engine is never idle for more than the scheduler's decision latency
while a window can be dispatched. A stream that has just become a candidate
or moved up a class may not have reached the selection's pick yet, and its
window could then be passed over for one that it outranks. Such a stream,
if it became a candidate or moved up a class in this cycle or the one
before, is compared with the pick on the keys that the selection uses in
this cycle: the class, then D in the third class, then the deadline, then
the lower stream number. The pick is offered while no such stream ranks
above it. A lone one that does ranks above every other candidate, so it is
offered in the pick's place, and two or more of them hold the offer until
the selection has seen them. For example, when sixteen windows are
announced two cycles apart, the first is offered within a few cycles of the
cycle it can be dispatched and the next ones go to the other idle engines
as they arrive, whether each is due after or before the ones ahead of it.
Announcements of new heads are at least two cycles apart, since a round
packet has at least one beat after its header, so the offer is held only
when streams move up a class within a cycle of an announcement or of each
other.

The offer does not wait for a top-up to change the debts within a class.
While every active stream is in debt a top-up comes in every cycle until one
of them has credit, and the order within the third class may then use debts
up to two cycles old. The sharing runs measure the engine time spent idle
beside a dispatchable window, and any such time past that latency is a
defect.

Preemption
^^^^^^^^^^

When more windows of the first two classes can be dispatched than there are
engines that will take them (idle engines, engines being saved with no
window loading beside the save, and engines asked to stop), the scheduler
asks one more engine to stop at its next leg boundary. It makes at most one
new request per cycle, each on a different engine, so several engines whose
leg boundaries fall close together can be stopped for several waiting
windows. A request is outstanding until the engine stops or ends the window,
or until it turns into a truncation (see Deadline guard).
A request goes out in the cycle after its pick. The pick sees every request
made up to its own cycle, but only the iterations that the engines completed
before that cycle.

An engine is not a candidate in the cycle in which a leg begins on it (the
window starts or resumes, or passes a leg boundary) or in the next cycle,
and no request goes out to it in those two cycles. The scheduler's count of
the iterations left follows the new leg one cycle later and the stop
cut-off two cycles later. The engine decided at the end of the old leg's
last pass whether to stop there, so a stop asked now lands at the end of
the new leg whichever of these cycles it is asked in, and the wait delays
no landing. A pick of that engine made in the cycle before its leg begins
is dropped, and the scheduler picks again. Meanwhile another candidate can
be stopped instead, and with legs of equal length its stop lands no later.
For example, engine 0 passes a leg boundary in cycle 100 while engine 3,
with the same leg length, is still in the initial pass of a leg that began
earlier. Both have L iterations left, but in cycles 100 and 101 only
engine 3 is a candidate, so it is picked even when engine 0's stream is
further over its share. From cycle 102 on the smaller B / w wins.

The candidates are the engines running a window that is not being truncated
and has no stop request, of a stream whose D is no more than the iterations
left in the engine's current leg, so that the stream is over its share by
the time the stop lands, and whose stop can still be committed from its
context by its deadline (the stop cut-off in Deadline guard). A stream
within its share is never stopped. The
candidates fall into three groups, and a group is used only when the ones
before it are empty:

1. windows that can be stopped without harm;
2. windows that would miss their deadline if they were stopped now;
3. windows within their share: those whose stream's balance covers the
   rest of the window (B >= cap - done), which are so within their share
   over their recent windows, and those whose rest fits their stream's share
   of the engines until their deadline while no waiting stream of a greater
   weight is owed a leg (see below). These are stopped only for an urgent
   window.

A window would miss its deadline if it were stopped now when the time left
to its deadline is less than

    70 n + 43 ceil(n / 8) + 782 + 70 L,  with n = cap - done,

where L is the longest leg that any engine is running. The constant 782
(``HB_SCHED_STOP_COST``) adds up the scan of its last pass (24), the initial
pass and scan of the leg it waits for on another engine (43 + 24), that
engine's save (356) and its own restore (247), both at their arbitration
bounds (see Cycle counts), and the final scan and hand-over (88). The leg it
waits for is the 70 L. The count done in this test, and the balance of
group 3, are taken as they were 3 cycles before, as for the latest start. A covered window is never
stopped for a window that is only eligible. Once stopped, its stream has no
credit left (its D was no more than the leg's last iterations), so it would
come back only after the other streams have used theirs, and its deadline
would be at risk however early it was. A stream that takes every engine it
can get has too small a balance to be covered while the engines are
contended, so a hard stream is stopped before a nominal window that has
been running long (see Isolation for light load).

The second test of group 3 looks ahead to the deadline. A running window
fits its stream's share of the engines until its deadline when

    (70 n + 43 ceil(n / 8)) W <= 4 w T,  with n = cap - done,

where W is the sum of the weights of the backlogged streams, w the weight of
the window's stream and T the cycles left to its deadline, counted up to
32,767. The left side is the window's remaining work scaled by W, and the
right side is what a share of w / W of the four engines gives in T cycles.
The scheduler selects each engine's figures, forms both products and compares
them in three registered stages, away from the pick's compare chain, so the
test takes the count done of 4 cycles before and T of 3 cycles before. The
stop rule takes the stream weights and the backlog from registers a cycle
behind the configuration, so W and w in this test are those of 4 cycles
before, and the weights in B / w below those of the cycle before. Dispatch
and commit read the weight as the interface says, in their own cycle.

Such a window is protected only while no waiting window of the first two
classes belongs to a stream that has D >= 8 and a greater weight than the
window's own stream. A stop hands the engine over for at least a leg, and 8
is the shortest one, so a heavier stream that is owed a whole leg may still
take the engine from a protected window, since it is due more of the
engines per cycle than the protected window's stream. A stream of the same
or a smaller weight waits for an engine to free, or for its window to
become urgent. Between such streams a stop moves neither stream's share
over the run: the protected window takes no more than its own share until
its deadline and then leaves its engine, and the waiting window is served
when it does. The stop would only cost a save, a restore and an initial
pass, and the stopped window, left with no credit, would in turn wait for
the others. The scheduler registers the owed flags and then the greatest
weight among them, so the pick sees the credit of 3 cycles before.

For example, take sixteen never-converging windows with legs of 8 that become
ready within 100 cycles of each other, stream 0 at weight 8 and cap 120 and
streams 1 to 15 at weight 1 and cap 34. W is 23, and a weight-1 window with 34
iterations left needs 2,595 x 23 = 59,685 against 4 x 16,000 = 64,000, so it
fits its share from its ready time on and keeps fitting as it runs. The
weight-1 windows waiting beside it hold one quantum (2 iterations) and do not
stop it, so each of them runs to its cap with one load once it has an engine.
Stream 0 receives 16 iterations of credit at once, and while its window waits
the running weight-1 windows are stopped for it at their leg boundaries. Each
stop hands its engine to the waiting window with the earliest deadline, so
some weight-1 windows change places before stream 0's window starts. On the
scheduler model (``dv/model/hb_sched_study.py`` on
``top_share_burst_legs8``) the burst takes 12 stops, and the closest window
is committed 2,188 cycles before its deadline, also with the rounds sent 16
cycles apart.

Now take sixteen such windows at weight 4 and cap 40, all with the same
period. Each stream's quantum is 8 iterations, so every waiting stream holds
a leg of credit, and each window fits its share from its ready time on
(3,015 x 64 = 192,960 against 4 x 4 x 16,000 = 256,000). Were a leg of credit
enough to lift the protection, each running window would be stopped at the
first leg boundary after its quantum, and the next four after theirs: 48
saves on the scheduler model, with windows truncated short of their caps.
With the weight compare no window is stopped, each runs to its cap with one
load, and the closest is committed 3,644 cycles before its deadline
(``top_share_burst_equal4``). Engines dispatched together also reach their
leg boundaries together, so stops at every leg would make their saves and
restores meet on the context banks as well.

A protected window keeps its engine leg after leg while windows of its own
or a smaller weight wait, and windows of weight 1 and 2 with less than a leg
of credit, and its stream goes into debt meanwhile. The hold lasts no longer
than the window's own share until its deadline. Under saturation at weights
1, 2, 4 and 8 (W = 60) a window at the cap of 200 fits its share only in its
last iterations, and on the scheduler model the fairness run gives the same
figures with the weight compare, with a leg of credit alone, and with no
lifting at all (``dv/model/hb_sched_study.py`` on ``perf_fairness``), so the
fairness run and the deadline run keep the figures given in Shares under
saturation and Isolation.

Note that an urgent window that finds no candidate in the first two groups
still stops a covered window. That window is then preempted with no credit,
so it is neither eligible nor urgent, and it waits for the other streams to
spend theirs before it can ask for an engine. It can so miss a deadline
that it would have met unstopped. We keep the stop because the urgent
window is within its own share too, and one of the two has to wait.

Within a group the scheduler picks the stop that lands first, that is the
fewest iterations left in the current leg. Among stops that land in the
same iteration it picks the stream furthest over its weighted share over
its recent windows, which is the smallest B / w (compared as B_a w_b <
B_b w_a), and then the lowest engine number.

The engine completes the leg, scans its last pass and reports stopped. The
context manager then saves the context and releases the engine, and the
window is preempted. Each stop counts once in the stream's ``PREEMPTIONS``
counter. When the window ends in that leg (converged, at the cap, or
truncated), the engine reports done instead and the request lapses without a
count.

Shares under saturation
^^^^^^^^^^^^^^^^^^^^^^^

In the fairness run every stream stays backlogged and receives every
top-up. Over one interval a stream is served the credit it received (Q w
for each top-up) plus the amount by which its D fell from the start of the
interval to its end. It is due w / W of the same total over all streams,
where W is the sum of the weights. Its deviation in iterations is then the
fall of its own D less w / W of the falls of all streams. The second term is
common to every stream and small, which leaves the deviation set by how far
the stream's own D moves across the interval. In the fairness run the 3%
target allows a move of about 1.8 iterations at weight 1, 3.7 at weight 2,
7.3 at weight 4 and 14.6 at weight 8.

Four effects move D by more than a quantum. The first is the leg. A window
can only be stopped at a leg boundary, so a stream that is dispatched with a
little credit runs a whole leg of 8 and ends about 8 iterations below that
credit. It then needs as many top-ups as the debt takes before it is
eligible again, 4 of them at weight 1. This swing comes with stopping at leg
boundaries, and no dispatch rule removes it.

The second is a window over its share that keeps its engine leg after leg.
With only the first top-up condition, a top-up waits until no active stream
has credit, and under saturation the streams that still have credit are
mostly running already. Every waiting window is then in the third class and
no stop is asked for, so the windows over their share on the other engines
go on into further legs until the running streams have spent their credit.
Each further leg adds 8 iterations to its stream's debt. The stream is
served well over its share in the interval in which it holds the engine and
well under it in the intervals in which it repays the debt at Q w a top-up.
For example, in the model's fairness run under that condition alone,
stream 12 (weight 1) was dispatched at cycle 1,057,326 with D = 8. No window
of the first two classes waited at any of its next seven leg boundaries, so
it ran eight legs and was stopped with D = -54. It was served 71% over its
share in that interval and 75% under it in the next.

The second top-up condition (Deficit and balance) removes these held legs.
The round now ends as soon as the waiting streams have spent their credit,
even while running streams still hold some. The waiting stream with the
least debt becomes eligible first, asks for a stop under the usual rules
and takes the held engine at its next leg boundary. A running stream with
credit is topped up like every other stream and keeps its engine while its D
stays above the iterations left in its leg.

The third effect comes with the deadline guard. A window that is truncated
ahead of its deadline leaves its stream without a head until the next window
is ready at that deadline, and a waiting head can no longer be dispatched
once it has passed its dispatch limit. Such a stream stays backlogged and
keeps its credit, but it is not active and does not hold back top-ups.
Around each burst of deadlines most streams are in this state while the few
active ones are in debt, and top-ups then come in consecutive cycles until
one of those has credit. Every stream gains a quantum from each of them.
Equal credit alone leaves the shares as they are. The second class,
however, then holds large credits ordered by deadline only, and within a
burst the deadlines follow the stream numbers. A stream whose D is more
than the rest of its leg is not a stop candidate, so the streams with the
earliest deadlines keep their engines until their credit is spent, and a
stream late in the order can wait with credit until its window passes its
dispatch limit. In the model's fairness run 16% to 22% of the credit of
each weight arrives while the stream's head cannot be dispatched, 74 of the
776 top-ups come in runs of consecutive cycles (up to 8 long), and D
reaches 44 at weight 4 and 90 at weight 8. No rule removes this effect yet.

The fourth effect comes from ingest, and it was the largest by far until
the linger after a truncated window was made 256 cycles long (Deficit and
balance). A stream's next window is ready only once ingest has written its
last round, and ring reads win three of every four syndrome SRAM cycles that
an input beat also wants. At every burst of deadlines the loads, restores
and folds read the ring while the next round of every stream comes in, so a
stream's ready time moves by multiples of 12 cycles (one packet of four
beats, each behind three reads) from one window to the next. In the RTL's
fairness run the ready times of stream 0 kept their spacing of 4 round
periods exactly, while those of streams 11 to 15 moved by up to 108 cycles.
With a linger of 4 cycles past the deadline, a window that came late found
its stream no longer backlogged, and the stream's credit was cut to 0. In
that run the next window was announced after the linger had ended at none of
the 120 hand-overs of streams 0 and 1, and at 36 of stream 15's and 54 of
stream 9's.

The cut itself costs only the credit held at that moment, but the balance
is never cut, so B grows by every cut. After a few dozen cuts B stays above
the 200 iterations of a whole window, and the stream's running windows are
covered (group 3 of Preemption), so they are stopped only for an urgent
window. They then keep their engines leg after leg while eligible windows
wait, their streams fall 150 to 200 iterations into debt, and their next
windows wait in the third class until they pass their dispatch limit and
are committed without an engine. At cycle 1,474,669 of the RTL run the
credit cut so far (B - D) was 0 for streams 0 to 2, 1,104 for stream 11 and
1,294 for stream 15, in line with the whole-run shares of that run (about
+12% for streams 0 to 2 and -11.9% for stream 15). The windows never
dispatched followed the late announcements (stream 1 had none of either,
stream 5 had 29 late announcements and 33 windows never dispatched, stream
9 54 and 57, stream 13 41 and 45).

The model with the ingest's port and the 4-cycle linger falls into the same
regime, as the table below shows. There, 383 hand-overs cut 16,662
iterations of credit, the balances reached 300 to 1,164 within 60 windows,
and the windows of every stream with cuts were covered in 97% to 100% of
the stop decisions that looked at them. The 586 windows never dispatched
came from streams 71 to 81 iterations in debt on average at their ready
time. On average each could be dispatched for about 14,000 cycles over its
share and for less than 1,000 within it. With the 256-cycle linger no
credit is cut in that run, the balances stay within -7 to 11 after 60
windows, and no window is covered.

The other waits of a saturated stream leave its D unchanged and do not move
its share:

* A window whose stream has credit and that waits for an engine while it
  can still be dispatched holds back the top-ups of every stream.
* The stream of a truncated window stays backlogged until 256 cycles after
  the window's deadline, and the credit it held goes to its next window.
* A stopped window waits in debt, and that wait is the repayment above.
* A preempted window waits for an idle engine while a new window may be
  loaded beside a save, and its D does not change meanwhile.

Before the deadline guard, the model's fairness run at Q = 2 gave -48.5%,
-17.0%, -8.0% and +3.7% at weights 1, 2, 4 and 8 with the first top-up
condition only and -21.4%, +8.0%, +5.7% and -4.3% with both, and with the
guard the first condition alone gave -74.7%, -39.9%, +27.6% and -15.9%.
The table gives the present model, with both top-up conditions, the
dispatch limit three cycles behind the ranks and Q = 2, measured with
``python3 dv/model/hb_fair_trace.py dv/tests/cases/perf_fairness.json``
(``--planned-ready`` for the first row and ``--trunc-linger 4`` for the
second). "Held" is the share of the iterations run in legs that began at a
leg boundary while the stream was over its share, whether windows of the
first two classes waited or not.

.. list-table::
   :header-rows: 1

   * - Ready times and linger after a truncated window
     - Weight 1
     - Weight 2
     - Weight 4
     - Weight 8
     - Held, weights 1 to 8
     - Never dispatched
     - Engine time on saves and restores
   * - as planned, no port (either linger)
     - -23.8%
     - +12.5%
     - -7.9%
     - +5.7%
     - 4.2%, 4.2%, 2.2%, 0.5%
     - 24
     - 8.4%
   * - through the ingest's port, 4 cycles
     - +224.3%
     - +96.5%
     - +76.8%
     - -66.6%
     - 36%, 43%, 56%, 45%
     - 547
     - 3.5%
   * - through the ingest's port, 256 cycles
     - -35.4%
     - +11.1%
     - -10.7%
     - -6.8%
     - 4.0%, 3.6%, 2.2%, 0.7%
     - 21
     - 9.8%

The RTL's run of the same case (``make perf-fairness``), with the 256-cycle
linger, gives -22.4%, -11.6%, +6.7% and -4.7%, with 17 windows never
dispatched, every stream within 0.2% of its weighted share over the whole
run and no interval in which a heavier weight was served less than a
lighter one. The model and the RTL differ in the timing of loads, saves,
restores and the output, so their worst intervals fall on different
streams.

What remains with the 256-cycle linger is mostly the swing of one leg and
one quantum. A stream's D moves over about 8 + Q w iterations in each turn,
and an interval boundary can fall anywhere in that move. That is 10 of the
62 iterations due to a weight-1 stream in an interval, or 16%, and 9.7% at
weight 2, 6.5% at weight 4 and 4.9% at weight 8. In the model's run the
rest comes from legs held over share (4.0% of the iterations at weight 1,
most of them begun while windows of the first two classes waited and were
given other engines) and from the credit gained around the bursts of
deadlines, which lets D reach 44 at weight 4 and 90 at weight 8. Of the 21
windows never dispatched, 18 belong to weight-1 streams about 9 iterations
in debt at their ready time.

One order of the second class has been measured on the model and not
taken. With the eligible windows ranked by D / w, most first, and by
deadline only on ties, the worst deviations at Q = 2 become -15.5%, +13.0%,
-8.4% and -5.2%, and the deadline run keeps its 4 misses
(``hb_sched_study.py`` with ``--eligible-by-credit``). It changes the
earliest-deadline order that the second class now has, and the RTL does
not have it.

Deadline guard
^^^^^^^^^^^^^^

Every frame is committed by its deadline D, so a window that has not ended
on its own in time is truncated at a truncation point TP = D - G. The guard
G covers what must still happen between the point and the commit cycle, and
it depends on the window's state, on the windows ahead of it on the commit
lane and on whether its stream holds a second ready window.

Windows committed without an engine share one lane in the context manager.
The rank r of a stream's head counts the windows of other streams that may
still be committed that way and come first in deadline order (the lower
stream number first on equal deadlines). A head counts in every state short
of its commit. A running window counts too, because it can still be stopped
and join the lane ahead of windows whose points have passed. A second ready
window counts whatever its head does, since it will need the lane once its
head has committed. x is 1 while the window's own stream holds a second
ready window and 0 otherwise, because the second window can be folded only
after the first one's carry is written.

.. list-table::
   :header-rows: 1

   * - Head window
     - Guard G (cycles)
     - At its truncation point
   * - running
     - 162, or 298 + 66 r with a second window
     - asked to truncate (``eng_trunc_req``)
   * - resuming, before its resume pulse
     - 162, or 298 + 66 r with a second window
     - asked to truncate once it runs
   * - new window loading, before its start pulse
     - 170 + 66 r, or 298 + 66 r with a second window
     - its load is aborted (``load_abort_req``)
   * - being saved
     - none while the save runs
     - preempted at the save's end, and committed from its context at once
       if its point as a preempted window has passed
   * - preempted
     - 136 + 66 (r + x)
     - committed from its saved context
   * - waiting, never dispatched
     - 136 + 66 (r + x)
     - committed with a zero correction, its events folded into the carry

The guards are built from the figures below. The two latencies are budgets
that the scheduler and the context manager must meet, and the bounds are
those of Cycle counts.

.. list-table::
   :header-rows: 1

   * - Constant
     - Value
     - Made of
   * - ``HB_SCHED_REQ_LAT``
     - 4
     - the scheduler, from the cycle a point is reached to its request on
       the port, using ranks three cycles behind the head registers
   * - ``HB_CTX_ABORT_LAT``
     - 30
     - the context manager, from ``load_abort_req`` to ``ctx_load_abort``
   * - ``HB_SCHED_COMMIT_COST``
     - 66
     - one commit without an engine, request to commit cycle: the longer
       of ``HB_CTX_COMMIT_BOUND`` (53) and ``HB_CTX_FOLD_BOUND`` (59) to the
       last word, and 7 to the commit cycle (Cycle counts)
   * - ``HB_SCHED_GUARD_RUN``
     - 162
     - 4, the rest of the iteration (70), the final scan (24) and the
       hand-over (64)
   * - ``HB_SCHED_GUARD_EL``
     - 136
     - 4, the window's own commit and one already on the lane (2 x 66)
   * - ``HB_SCHED_GUARD_ABORT``
     - 34
     - 4 + 30, before the aborted window asks for the lane
   * - ``HB_SCHED_STOP_GUARD``
     - 380
     - the scan (24) and the save at its bound (356)
   * - ``HB_SCHED_START_MARGIN``
     - 113
     - one initial pass and one iteration, 43 + 70
   * - ``HB_SCHED_DISPATCH_CUT``
     - 470
     - the start of a new window at its bound (357, the larger of the load
       bound 206 and the save bound 356 + 1) and the start margin
   * - ``HB_SCHED_RESUME_CUT``
     - 360
     - the restore at its bound (247) and the start margin

A running window asked to truncate ends at its next iteration boundary, or
at the end of a later leg's initial pass when the request comes during that
pass, and is committed from its engine. 70 + 24 + 64 so covers the rest of
the window whatever it is doing. A loading window whose point passes is
aborted in the load and becomes a window that never ran. It then asks for
the lane at once, since its point as such a window has passed too, so its
guard is the abort followed by the lane, 34 + 136 + 66 r. The scheduler
takes the larger of this and the running guard (162), and with these
figures the abort and the lane are always the larger. When the start pulse
comes before the context manager answers the abort, or in the same cycle,
the start wins.
The request is dropped and the window is a running one with its running
point.

*The commit lane.* Every commit without an engine is requested at its point,
so every request on the lane is past its point. The scheduler offers a
commit only while the context manager is ready to take it, and then offers
the earliest deadline among the heads past their points (the lower stream
number on ties), so no offer stands while an earlier deadline falls due.
The points it compares use each head's rank with the same delay as the
dispatch limits (see Dispatch limit below). When a window ahead of a head
leaves the lane with an offer that shows in cycle t (it is resumed, say),
the head can still be offered at the point of its old rank up to cycle
t + 2. When a window joins the lane because its engine shows stopped in
cycle t, a head whose point had passed at its old rank can be offered up to
cycle t + 3 ahead of a head with an earlier deadline whose point has passed
only at the new rank. A commit on the lane goes ahead of loads, saves and
restores on the context banks and ahead of loads and restores on the ring.
With the points spaced by 66 cycles in deadline order, a window of rank r
waits for at most one commit already on the lane and the r commits ahead of
it, so it is committed by its deadline as long as its point does not lie
before its ready time. For example, three windows that
never ran with deadlines 10,000, 10,010 and 10,020 and nothing else on the
lane have their points at 9,864, 9,808 and 9,752. The third asks by 9,756
and is committed by 9,822, the second by 9,888 and the first by 9,954 at the
latest. Every point lies after its ready time while 4 ``PERIOD`` >= 136 + 66
(r + x), which with sixteen streams holds at a ``PERIOD`` of at least 546
cycles (r + x up to 31), or 282 with one window per stream. Below that,
windows committed from the lane can be late.

A second window joins the lane only when its head has committed, so its
head must be gone by the second window's point. A head on an engine is
therefore truncated 298 + 66 r before its deadline (the running guard and
the second window's lane point at the head's rank). A head committed from
the lane holds the lane for its second window from its offer until the
second window's rank has settled, 3 cycles after it becomes the head, and
no later deadline is offered meanwhile. The context manager is ready for the
next offer at the last word, up to 7 cycles before the commit cycle, so the
wait fits inside the 66 cycles of the head's commit. The hold is taken only for a
second window that is already queued when its head is offered. One
announced after that offer waits for the lane like any other head once its
first window has committed. A head that leaves with its second window
queued, from the lane or from an engine, also keeps later deadlines off the
lane for the 3 cycles in which the second window's rank settles.

The spacing assumes that no window joins the lane's windows ahead of one
whose point has passed. A window that does so can delay a window already
requested by one commit (66 cycles). The stop cut-off and the loading guard
keep a stopped or loading window from joining after its own point, but a
window that becomes ready with an earlier deadline than windows already on
the lane (a stream with a much shorter round period) can still do so.

*Stop cut-off.* A running window is a stop candidate only while

    LAND + 380 + 136 + 66 (r + x) <= D,

where LAND is the latest cycle at which a stop of its engine lands: the cycle
of the engine's last iteration tick plus 70 for each iteration left in its
leg, or, while a leg's initial pass runs, the cycle the leg began plus
43 + 70 L. 380 is the scan and the save at its bound, and 136 + 66 (r + x)
the commit from its context. A stop request that is still outstanding when
the test fails turns into a truncation: the scheduler raises
``eng_trunc_req`` on that engine and drops the stop, and since a pending
truncation wins over a pending stop at the leg boundary, the engine reports
done and not stopped. LAND does not move within a leg, so this happens
only when the rank rises or when the leg ends before the request reached
the engine and the stop would land a leg later.

*Dispatch limit.* A new window is offered an engine only while its loading
point is at least 470 cycles away, and a preempted window only while its
running point is at least 360 cycles away. With r = x = 0 that is 640 and
522 cycles before the deadline. In both cases the window must also be short
of its lane point (136 + 66 (r + x) before the deadline). A new window's
loading limit always comes first, but from r = 6 a preempted window reaches
its lane point before its resume limit (532 against 522 cycles with x = 0),
and the lane point then ends its time as a candidate. A window past its limit
is never given an engine. It is committed without one at its point and spends
no engine time, and no head is offered an engine and the lane in the same
cycle.

The ranks are counted from the scheduler's head registers. These take an
event at the ports (an engine's state, the end of a save, a commit, an
aborted load, a halt or a new window) in the next cycle, and the scheduler's
own offers (a dispatch or a commit on the lane) in the cycle the offer shows
on its port. The scheduler then counts the ranks in two registered stages
and registers each limit after them. A rank change from an event at the
ports in cycle t so reaches both limits in cycle t + 4, as it reaches the
lane offer and the other requests, and one from an offer that shows in cycle
t reaches them in cycle t + 3. A disable is seen in cycle t + 3 too, because
the enable bit enters the count without the head register. When a head
leaves the lane with an offer in cycle t (a preempted window is resumed,
say), the heads behind it can be dispatched again, and their streams count
as active again, from cycle t + 3. A head whose rank rises because an engine
stops or a window is announced in cycle t stays dispatchable up to cycle
t + 3. A stream with no window keeps its last head's deadline in its head
register, so a window announced into the empty queue in cycle t is ranked
from that deadline until its own rank reaches the limits in cycle t + 4. It
can so be dispatchable and make its stream active in cycles t + 2 and t + 3
at the old rank, as a window that follows its predecessor at the head can.
For example, a preempted head at rank 7 closes at its lane point, 598
cycles before its deadline, and waits there while the lane commits another
window. If a head ahead of it is offered its resume in cycle t while it is
still more than 532 cycles from its deadline, its lane point moves back to
532 cycles before the deadline, and it is a candidate again from cycle
t + 3.

*Second ready window.* A packet with a gap can complete two windows of a
stream a few cycles apart. The second can be folded only after the first
one's carry is written, so while it waits every lane point of the first
window moves 66 cycles earlier (x = 1), its running point lies at the second
window's lane point less the running guard, and the second window counts in
the ranks of other streams whatever its head does.

Under saturation most windows end on the lane, and the guard takes engine
time from the windows with the latest deadlines of each burst. On the
scheduler's timing model of the fairness run, with the ready times that the
ingest's port gives and the rules of this specification, the 24 intervals
hold 1,425 windows committed from their contexts, 480 truncated on their
engines and 15 that never ran. Shares under saturation gives the worst
deviations in an interval and how the guard and ingest move them.

Truncation
^^^^^^^^^^

At its truncation point a window is ended as follows.

* A running window ends at its next iteration boundary, or at the end of a
  later leg's initial pass, and is committed from the engine as usual, with
  its best decision (the kept solution of lowest weight, else the best
  unconverged decision with the unconverged flag).
* A new window that is still loading is aborted in the load and becomes a
  window that never ran, unless its start pulse comes first.
* A window being saved completes its save and is then treated as preempted.
* A preempted window is committed from its saved context without an
  engine, with the result it had when it stopped.
* A waiting head window that was never dispatched is committed without an
  engine, with a zero correction, the unconverged flag, 0 iterations, 0 legs
  and 0 solutions. The events of its rounds 0 to 3 are folded into the carry
  per check (carry' = carry XOR e(c, 0) XOR e(c, 1) XOR e(c, 2) XOR e(c, 3)),
  so that the next window's round-0 syndrome still accounts for them.
  Only the head window is truncated. A window queued behind a committing
  head is truncated once it becomes the head, after its predecessor's carry
  is written, so the fold never meets an older carry write and frames of
  one stream stay in window order.
* A halted or disabled stream's windows are dropped without frames and are
  not truncated. A disable during any load of a new window, beside a save
  or not, aborts the load and drops the window.

A truncated window carries the truncated flag. The late flag is set only
when the window's commit cycle comes after its deadline, which with the
guard happens when a full output buffer holds the commit under
backpressure or when ``PERIOD`` is below the limit of the commit lane (Deadline guard). A truncated window has not ended on its own by its deadline,
so it counts as a deadline miss in ``MISSES``, logs ``DEADLINE`` and raises
the ``DEADLINE`` interrupt cause whether it is late or not, and so does a
late window. Its rounds 0 to 3 are released at the commit, so the stream's
next window starts on time and its ring never holds more than 12 rounds
when rounds arrive at the programmed period. Overload in one stream so costs
that stream accuracy, and its truncated commits take their place on the
lane by deadline like any other.

Isolation
^^^^^^^^^

A window at the cap of 200 with legs of 8 takes 200 x 70 + 25 x 43 =
15,075 cycles of iterations and initial passes. With the load of a new
window (37 cycles alone, within the allowance of 200) and the final scan
and hand-over (24, and 43 to 64), it needs 15,179 to 15,200 of its 16,000
cycles at the minimum round period when it starts at once, so it can start
800 to 821 cycles after its ready time. The running guard does not shorten
this, because its last iteration only has to end 88 cycles before the
deadline (see Latest start).

When every engine is busy, such a window waits for a stop. Its stream
receives its quantum in the cycle it becomes backlogged, so it can ask for
a stop within the scheduler's 16 cycles of decisions. The stop lands at the
victim's next leg boundary. The longest wait comes from a victim whose leg
has just started:

* its initial pass and 8 iterations, 43 + 8 x 70 = 603 cycles;
* its scan, 24 cycles;
* its save, 80 cycles alone, 112 when two saves meet and 128 beside a
  restore (measured at top level), and 356 at its arbitration bound;
* one cycle to the start, since the new window loads beside the save;
* the scheduler's decisions, 16 cycles.

That is 724 cycles with the save alone and 772 with the longest save
measured, inside the 800 with 76 and 28 cycles to spare. The arithmetic
closes for any save of up to 156 cycles. With the save at its bound of 356
it does not close: the wait is 1,000 cycles, 200 more than the 800 (179 more
than the 821). The bound needs three other saves and a run of commits from
contexts on the banks at once, and a window that needs the cap behind such
a save is truncated up to 3 iterations short of it and misses its deadline.

The stop goes to a victim only if one is a candidate. A window whose stream
is covered by its balance is stopped only for an urgent window, and with
the small quantum a window that needs the cap is not urgent at its ready
time. When every running window is covered, the window waits for an engine
to free, as behind a burst below. A stream that takes every engine it can
get has too small a balance to be covered only while the other streams keep
the top-ups rare. Under light load the top-ups come whenever that stream
has spent its quantum, so its balance need not fall, and it can be covered
too. It then keeps its engine against an eligible window.

The protection holds only against victims with legs of 8. A victim with
legs of 64 makes the wait 43 + 64 x 70 + 24 + 80 + 1 = 4,628 cycles, which
no window at the cap can absorb. The leg length of 8 to 64 is a class
parameter, so a class with legs longer than 8 may run beside the nominal
streams, but the nominal streams' windows are then not protected, and a
window of theirs that needs the cap misses its deadline behind such a
victim. The stop rules still use the longest leg that any engine runs, so
a window that would miss its deadline behind such a leg is stopped last.

A window that waits for an engine behind other windows, and not behind a
stop, is bounded only by the caps of the windows ahead of it. When every
window of a burst fits its stream's share of the engines until its deadline
(Preemption), the running windows keep their engines against windows that
are only eligible, so the burst costs no more saves than the stops that
heavier streams owed a leg ask for. The burst of sixteen windows with legs of 8
given there needs 630 iterations against about 850 that four engines give
in the 16,000 cycles to the deadlines, and every one of its windows runs to
its cap by its deadline.
When more than four windows that may each need the
cap of 200 become ready within a few hundred cycles of each other, the caps
no longer bound the burst inside what the engines give, and the fifth
one starts only when one of the first four ends or is stopped. If it needs
200 iterations and starts more than about 850 cycles after its ready time,
it is truncated short of its cap and misses its deadline, and stopping one
of the windows ahead of it would cost that window its deadline in turn if it
also needs the cap. The scheduler cannot know which window will run to the
cap, so such a burst cannot be protected. The deadline run has such bursts.
All sixteen streams run at the same round period and their rounds are sent
back to back, so the windows of all sixteen become ready within about 100
cycles of each other every 16,000 cycles. The deadline target is missed
whenever a burst holds such a window, and these misses are listed.

*Soft windows.* A soft window is costed as a hard one. Its codes come
through their own read port and are written on the engine's wide port, also
beside a save, and a context holds no codes. A soft new window so starts
within the same 206 cycles as a hard one and a soft restore within the same
247 (see Cycle counts). A soft load beside a save has written every word by
cycle 37 of an 80-cycle save and starts the cycle after the release, and a
soft load alone takes 37 cycles, as a hard one does. The latest start, the
stop cost, the dispatch and resume limits and the arithmetic above use only
these figures and the save, so ``HB_SCHED_FIXED_COST``,
``HB_SCHED_STOP_COST`` and the guard constants are the same for soft and
hard windows. The soft restore alone is longer (89 cycles against 83), but
no cost uses the restore alone.

Dispatch and load
~~~~~~~~~~~~~~~~~

Every engine has its own load sequencer in the context manager, so windows
dispatched to different engines load at the same time. A new window is
written through the engine's access port as 29 words. These are the 24
syndrome words (the 8 rounds of events transposed from rounds to checks,
with the carry folded into round 0), WIN0 (stream, epoch, window sequence,
cap, S, copy id and erasure flags latched at dispatch), WIN1 (the seed) and
the class words CLS0 to CLS2 of the copy. Then the sequencer pulses start.
No schedule row is written (see Code tables).
Every request to the syndrome SRAM and the code tables carries the stream
tag of its window, and the owner of the region is checked.

A window of a soft stream also needs its codes and its soft prior table.
The stream's mode bit is taken at dispatch, which is safe because it cannot
change while the stream is enabled, and it goes to the engine as WIN0 bit
52. The sequencer then also reads the window's 8 rounds from the code ring,
one whole round per request in round order, and writes round t through the
wide port as row 0xC0 + t. It reads table words 147 to 149 right after the
three class words and writes them as SOFT0 to SOFT2 once CLS2 is written,
ahead of any syndrome word that is still waiting. A soft window so takes 32
access-port words and 8 wide rows. A hard window issues none of these reads
and writes and loads exactly as before. Every code read carries the stream
and epoch of its window, and ingest checks it against the ring slot as it
does for an event read. A code read that fails the check is handled like
an event read that fails it.

The sequencer reads the ring one ring word at a time across the rounds:
word 0 of rounds 0 to 7, then word 1, then word 2. Syndrome word a holds
checks 6a to 6a+5 of all 8 rounds, so words 0 to 9 can be written once the
first 8 reads are in, words 10 to 20 after 16 reads and words 21 to 23 after
all 24. WIN0 and WIN1 are written first, the class words as they arrive and
each syndrome word as soon as its ring words are in. Writing WIN0 first also
gives the engine time to prefetch the schedule rows of the window's copy.

The four sequencers share the syndrome SRAM with ingest and the code-table
port with the schedule broadcast. Each port takes one request per cycle. The
engine-less commit below reads the ring too and goes first whenever it asks,
and the sequencers are granted round robin in the other cycles. The port
answers in request order, and a small FIFO of requester numbers routes each
answer back. Ring reads win three of every four syndrome SRAM cycles that
an input beat also wants. A request that the port offered and did not take
stays on the port, so a commit that asks in the next cycle waits for it.

The code ring has a read port of its own, which the four sequencers share
round robin in the same way. Ingest refuses it only in the cycle after it
accepts a soft packet, which is at most one cycle in three because a soft
packet has at least three beats, and it answers a round
``HB_CODE_RD_LAT`` (3) cycles after it takes the request. In a new window
the wide port carries nothing but code rows, so every row is written in the
cycle its answer returns. This holds even while the engine is still stopped
for the previous window's save, because the code memory is not part of a
context.

A dispatch may name an engine that is still stopped, whose save has not
finished. The incoming window's syndrome, WIN0, WIN1 and class words then go
through the access port beside the save, once the save has read the relay
state words in its first cycles, and the code rows of a soft window go from
the start. The start pulse waits for the release of the saved window and
comes in the cycle after it, the release being the cycle in which the save
ends (see Cycle counts). A restore into a stopped engine writes nothing but
a soft window's code rows before the release, so its cycle count starts
there.

The scheduler can take a new window back before it starts. It raises
``load_abort_req`` for the engine and holds it until the answer. The
sequencer then issues nothing more, waits for the ring, code ring and table
answers already on their way and pulses ``ctx_load_abort`` for the engine
through the report queue (see Disable and errors), within
``HB_CTX_ABORT_LAT`` cycles of the request (see Cycle counts). No start
pulse follows. Words already written stay in the engine, which is harmless
because the next load writes all its words and rows again. The ring rounds
are only read, never released, so the window can still be folded by an
engine-less commit later. A load beside a save is aborted in the same way,
and its engine goes idle at the save's release as usual. The request applies
to new windows only and is never raised during a restore.

The start pulse and the request can meet. When the load finishes (its last
word written and the engine idle) in a cycle in which the request is high,
the start wins. Start is pulsed in the next cycle, no abort answer follows,
and the scheduler truncates the running window instead. The scheduler may
still hold the request in the cycle after the start pulse, where it is
ignored, and drops it after that.

Context memory
~~~~~~~~~~~~~~

A preempted window's context is kept in twelve single-port 1024x64 banks,
bank l holding lane l of the marginals. Stream s owns words 64 s to 64 s +
63 of every bank. A context is one marginal row per variable cycle (768
bits, one word in each bank), the 36 rows of the kept decision that can
still be committed, and a record of eight words. The codes of a soft window
are not saved, because a restore reads them from the code ring again.

.. list-table::
   :header-rows: 1

   * - Word of stream s
     - Banks
     - Content
   * - 64 s + b, b = 0 to 35
     - bank l
     - marginals of lane l in variable cycle b, as engine row 0x00 + b
   * - 64 s + 36 + floor(b / 6)
     - bank 2 (b mod 6) and 2 (b mod 6) + 1
     - decision row b (engine row 0x40 + b or 0x80 + b): bits ``[63:0]`` in
       the even bank, ``[95:64]`` in bits ``[31:0]`` of the odd bank
   * - 64 s + 42
     - banks 0 to 3
     - relay state words 0 to 3 (engine words 0x580 to 0x583)
   * - 64 s + 42
     - bank 4
     - WIN0 as loaded
   * - 64 s + 42
     - bank 5
     - WIN1 (seed) as loaded
   * - 64 s + 42
     - bank 6
     - the engine result at the stop
   * - 64 s + 42
     - bank 7
     - tag: ``[3:0]`` stream, ``[15:8]`` epoch

Only one kept decision is saved. When the result at the stop has the
unconverged bit clear a solution is kept, and the best unconverged decision
can never be committed again, so the best solution is saved. Otherwise the
best unconverged decision is saved. The record's result says which one a
restore writes back. The six rows of one decision word address fill all
twelve banks, so a restore or a commit reads six decision rows in one bank
cycle.

Each stream has an owner record (valid, epoch) in flops. A save writes the
stream's context and sets the record, and a restore or a commit from the
context reads it and clears the record. Every access carries the stream and
epoch of its window and is checked against the record before it reaches a
bank. A read needs a valid record of its epoch, and a save's write needs a
free record. A mismatch suppresses the access, aborts the window without a
frame, logs ``TAG_MISMATCH`` with the window sequence as detail, raises the
interrupt and halts the stream. A restore or a commit also checks that the
tag word names its stream and epoch.

Saves and restores
^^^^^^^^^^^^^^^^^^

Every engine has its own save, which starts when the engine reports stopped.
It reads the four relay state words through the access port and bids for
the banks row by row: the 36 marginal rows, the 36 rows of the kept decision
and then the record. Each granted row is read through the engine's wide
port in the next cycle and written into the banks in the cycle its data
returns, so a save buffers nothing and never stalls once a row is granted.
The record is written last. The engine is released and the scheduler told
``save_done`` in the same cycle, and from then on the record is owned.

A restore is a load that also reads the context. Its sequencer bids for the
record first, then for the decision words and the marginal rows. A marginal
row goes from the registered bank outputs straight into the engine's wide
port. A decision word brings six rows into a buffer of six rows, which
writes them through the wide port in the cycles that no marginal row needs.
The next decision word is read only when the buffer will have drained by the
time it arrives. WIN0, WIN1 and the relay state words come from the record,
the class words from the copy that WIN0 names, and the events are read from
the ring again, which keeps them until the window is committed. The restore
pulses resume once the 33 access-port words and the 72 rows are written.

A restore of a soft window also reads its codes from the code ring again
and writes SOFT0 to SOFT2 again, so it writes 36 words and 80 rows. The
marginal and decision rows keep the wide port first, so a code row whose
answer returns while they are written waits in a buffer of two rows. To
keep that buffer from overflowing, a restore offers a code read only while
the rows held and the reads on their way leave room for its answer.

The banks are granted every cycle, greedily: the engine-less commit first,
then one round robin over the four engines, in which each engine bids with
its save or its restore. An engine never has both bidding, because a save
bids only while its engine is stopped and a restore only while it is idle.
Accesses to disjoint banks go in the same cycle. The round-robin pointer
moves past the first bidding engine only when that engine is granted. When
the commit has taken that engine's banks, the pointer holds, so such a
cycle costs a waiting client one cycle and no more. A marginal row and a
decision word take all twelve banks, a saved decision row two and the record
eight. An access is granted in one cycle, presented to the banks four cycles
later (when a save's wide-port data arrives) and its data is back three
cycles after that. The 1024x64 macro gives its data 7.4 ns after the clock
at the slow corner, so every bank output is registered before it is
selected.

Between two of its own grants, a save or a restore so waits for at most
one grant of each other engine, whatever that engine is doing, and for the
commit. Cycle counts gives the resulting bounds.

Engine-less commits
^^^^^^^^^^^^^^^^^^^

A window truncated without an engine is committed by a unit of its own. A
commit from a context reads the record, checks the tag, hands the window to
the commit unit with the saved result and then reads the kept decision, six
rows per decision word, passing one row a cycle in the packed commit format
below. A commit of a never-dispatched window reads its rounds 0 to 3 from
the ring, folds them into the carry and passes an all-zero decision.

These commits go ahead of every save, restore and load on the banks and
on the ring. The scheduler asks for each one at its truncation point, so the
commit must end in a known time whatever the loads do (see Cycle counts).
A commit is held back only while the four frame slots of the context lane
are full. The output reader never waits for that lane's writes and starts a
frame every 41 cycles, sooner than the lane can commit, so with the consumer
ready the slots fill only when frames of the engine lanes, committed ahead,
hold the reader for several of the lane's commits. Output backpressure
fills them too. One commit runs at a time, and the next request is taken at
the earliest in the cycle after the previous commit's 36th word.

When a context read fails its owner check after the window has been handed
over, the context manager sends no more words and pulses ``ctxc_drop`` to
the commit unit instead, which frees the frame slot with no frame, carry or
ring release. The error is logged and the stream halted as for any other
mismatch. The drop never shares a cycle with a word.

Disable and errors
^^^^^^^^^^^^^^^^^^

Disabling a stream discards a preempted context at once and clears its
record. A window being saved is discarded when the save ends, and the
engine is still released. A restore that is still reading the context when
the disable comes leaves at once with a load abort and logs no error, and a
restore past that point completes, so that the scheduler aborts its engine.
A new window that is still loading when its stream is disabled also leaves
at once with a load abort, beside a save or not, and the scheduler drops the
window. Only a disable in the cycle
in which the load finishes lets the window start, and the scheduler then
aborts the engine at its next iteration boundary.
A commit from the context that has not yet been handed over leaves with a
drop to the scheduler. One already handed over fails its next context read,
because the disable cleared the record, and is dropped with ``ctxc_drop``
without an error.

A halted stream loses its window in the same way. The ingest halts a
stream by itself on ``SYNC_LOST``, and the top level passes that log report
to the scheduler as a halt, which retires the stream's windows as a disable
does and also stalls the stream. The context manager and the commit unit see
every halted stream as disabled, because the top level masks their enable
bits with the ingest's halted flags and adds the ``SYNC_LOST`` report to their
disable pulses. A window running when the report arrives so ends at its next
iteration boundary, a waiting one is never dispatched, and one in a load, a
save, a restore or a commit is dropped where a disable in that cycle
would drop it. A halt of the context manager or the commit unit comes with
its own window already dropped, and a stream has no other window outside the
scheduler. These halts go straight to the scheduler and the ingest, and they
reach the other two units only through the masked enable bits a cycle later,
when nothing of the stream is left there. We do not derive the scheduler's
halt from the rise of the ingest's halted flag, because that would hand
every such halt to the scheduler a second time.

The record is cleared after the last context read of a restore or a commit,
also when the window was aborted. A save that finds the record of its
stream still valid is a mismatch. Its writes are dropped, the engine is
released and the window leaves with a drop to the scheduler. The outcome of
every save, load abort and engine-less commit goes through one report per
cycle, so at most one ``save_done``, drop or ``TAG_MISMATCH`` leaves in a
cycle.

Cycle counts
^^^^^^^^^^^^

A load or a restore is counted from the cycle of its dispatch handshake
(cycle 0) to the cycle of its start or resume pulse, a save from the first
cycle in which the engine reads stopped (cycle 0) to the cycle of its
release, and an engine-less commit from its request handshake (cycle 0) to
its 36th word. The context checker prints every one of these counts. Alone,
with no other client on the ports, they come out as follows.

*New window, 37 cycles.* The first ring read goes out in cycle 1 and the
reads follow one a cycle. The eighth read (word 0 of round 7) answers in
cycle 11, so syndrome word 0 is written in cycle 13 and the 24 syndrome
words take cycles 13 to 36. WIN0 and WIN1 go out in cycles 2 and 3 and the
class words in cycles 6 to 8. Start is pulsed in cycle 37.

*Save, 80 cycles.* The banks are granted in cycles 1 to 73 (36 marginal
rows, 36 decision rows, the record) and each row is written into the banks
5 cycles after its grant, the last in cycle 78. The relay state words are
read in cycles 2 to 5. The release comes in cycle 80.

*Restore, 83 cycles.* The record is granted in cycle 1, the first decision
word in cycle 2 and the marginal rows in cycles 3 to 38. A row reaches the
engine 7 cycles after its grant, so the marginal rows are written in cycles
10 to 45 and the decision rows, which yield to them, in cycles 46 to 81.
Resume is pulsed in cycle 83.

*Commit from a context, 53 cycles.* The record is granted in cycle 1 and
returns in cycle 8, the window is handed over in cycle 9, and the six
decision words are granted every six cycles from cycle 10, so the 36 words
leave in cycles 18 to 53. A commit of a never-dispatched window reads 12
ring words instead and takes 54 cycles.

*Soft new window, 37 cycles.* The code reads go out in cycles 1 to 8 and
their rows are written in cycles 4 to 11. The soft prior words are read
right after the class words and written in cycles 9 to 11, before the
first syndrome word, so start still comes in cycle 37.

*Soft restore, 89 cycles.* Code rows 0 to 3 are written in cycles 4, 5, 8
and 9, before the first marginal row. Rows 4 and 5 return in cycles 12 and
13 and wait in the buffer until the decision rows end in cycle 81. Rows 6
and 7 are read once the buffer has room and written in cycles 86 and 87,
and resume comes in cycle 89.

When clients overlap, the commit without an engine goes first on the banks
and on the ring. The saves and restores share the banks in one round robin
over the engines, and the four sequencers share the ring round robin in the
cycles that the commit leaves (see Dispatch and load, Saves and restores and
Engine-less commits). The bounds below follow from these rules. The context
checker asserts each of them on every access, and ``rtl/include/hb_defs.vh``
carries them for the scheduler.

*Commits without an engine.* A commit from a context is granted the banks
in the first cycle it bids, so it takes its 53 cycles whatever the other
clients do, as long as a frame slot is free. A fold has its 12 ring reads
first on the port, but a sequencer read already held on the port goes ahead
of them and ingest still takes one cycle after every three reads, so its
12th read goes by cycle 17 and the fold ends by cycle 59. The next commit
is taken one cycle after the previous one's 36th word at the earliest, so
commits start at least 54 cycles apart. A commit from a context then makes
at most 7 bank grants (the record and six decision words) in any 54
consecutive cycles, and a fold makes none.

*Save.* In every cycle the first bidding engine from the round-robin
pointer is granted unless the commit holds its banks, and the pointer then
moves past it. Between two grants of a save, each of the other three
engines is so granted ahead of it at most once, and every other cycle it
loses is a commit grant. Its 73 accesses are granted by cycle 4 x 73 = 292
plus K, the number of commit grants in that time, and the release follows
within 15 cycles (7 to write the last row and up to 8 in the report
queue). K is at most 7 x ceil(L / 54) for a save of L cycles, and
L = 307 + K holds at K = 49, which gives the bound of 356 cycles.

*Restore.* A restore makes 43 accesses (the record, six decision words and
36 marginal rows), and each of them waits for at most three grants of other
engines as above. Once its marginal rows are all granted, it holds each
remaining decision word (five at most) for up to 5 cycles until the row
buffer has room. The last access is granted by 43 + 3 x 43 + 25 = 197 plus
K, and the resume follows within 15 cycles. L = 212 + K holds at K = 35,
which gives 247 cycles whether the other engines save or restore. Its ring
reads and access-port writes end within the bound of a new window.

*New window.* Loads use no banks. Four loads dispatched in consecutive
cycles beside a saturated input, with folds back to back taking their 12
reads first, have their last ring read by cycle 193 after the first
dispatch, and the last of them starts by cycle 206.

*Load abort.* A sequencer that sees ``load_abort_req`` in cycle 0 issues
nothing new from cycle 1, but a ring read that it has already offered stays
on the port until it is taken. A read held on the port, the 12 reads of a
fold and one read of each other sequencer can go ahead of it, 15 reads in
all, and ingest takes a cycle after every three, so the offered read goes by
cycle 21 and its answer returns in cycle 24. Table reads are answered
sooner. The sequencer reports in cycle 26, and since the report queue takes
the sequencers first, lowest engine first, ``ctx_load_abort`` comes by
cycle 27 + 3 = 30. The old figure of 17 cycles left out the fold ahead of
the offered read. A code read that is on the port is taken within 6 cycles
(see below), and its answer is back well before that of the ring read.

*Soft windows.* Each sequencer offers one code read at a time. In any six
consecutive cycles ingest refuses the code port at most twice, and each of
the other three sequencers is taken ahead of a waiting read at most once,
so a read offered in cycle c is taken by cycle c + 5. A new window offers
its next read in the cycle after one is taken, so its eighth read is taken
by cycle 6 x 8 = 48 and its last row is written by cycle 51, whatever the
other engines do (``HB_CTX_SOFT_CODE_BOUND``). For four loads the table
reads grow from 12 to 24, which still end long before the ring reads, and
the soft prior words go ahead of the syndrome words on each engine's own
access port. Soft packets also load the syndrome SRAM less than hard ones,
since their confidence beats do not go into it. Four soft loads started
together beside a saturated input so keep the figures of four hard loads,
140 cycles without engine-less commits and 206 with folds back to back
(``HB_CTX_SOFT_LOAD_BOUND``).

The isolation arithmetic hides the new window's load inside the victim's
save. A soft load alone is done in 37 cycles, so one dispatched at the stop
of a save alone (80 cycles) has written every word and row long before the
release and starts in the cycle after it, like a hard one.

A soft restore keeps the context rows first on the wide port, so its bank
accesses, ring reads and access-port words keep the bounds of a hard
restore. Its code rows come after them only where they meet. Without
context rows, the first two rows are written by cycles 9 and 15 after the
dispatch, and every later row within 9 cycles of the row two before it,
since its read is offered in the cycle after that row leaves the buffer,
taken within 6 cycles and answered 3 cycles later. The eighth row is so
written by cycle 42, and each of the at most 72 cycles in which a context
row holds the wide port delays the code rows by one cycle at most, which
gives cycle 114 (``HB_CTX_SOFT_RESTORE_CODE_BOUND``). The resume follows
2 cycles after the last row. A soft restore therefore keeps the restore
bound of 247 cycles (``HB_CTX_SOFT_RESTORE_BOUND``).

.. list-table::
   :header-rows: 1

   * - Case
     - Bound (cycles)
     - Constant
   * - commit from a context, to its 36th word
     - 53
     - ``HB_CTX_COMMIT_BOUND``
   * - commit of a never-dispatched window, to its 36th word
     - 59
     - ``HB_CTX_FOLD_BOUND``
   * - save, beside saves or restores on the other engines and commits back
       to back
     - 356
     - ``HB_CTX_SAVE_BOUND``
   * - restore, beside saves or restores on the other engines and commits
       back to back
     - 247
     - ``HB_CTX_RESTORE_BOUND``
   * - new window, four loads, saturated input and folds back to back
     - 206
     - ``HB_CTX_LOAD_BOUND``
   * - load abort, request to ``ctx_load_abort``
     - 30
     - ``HB_CTX_ABORT_LAT``
   * - soft new window, four loads, saturated input and folds back to back
     - 206
     - ``HB_CTX_SOFT_LOAD_BOUND``
   * - soft restore, as a restore
     - 247
     - ``HB_CTX_SOFT_RESTORE_BOUND``
   * - soft new window, dispatch to its last code row
     - 51
     - ``HB_CTX_SOFT_CODE_BOUND``
   * - soft restore, dispatch to its last code row
     - 114
     - ``HB_CTX_SOFT_RESTORE_CODE_BOUND``

Two of these bounds are over the load allowance of 200 cycles in Window
budget, and soft windows share them. A new window can take up to 206 cycles
with four loads, a saturated input and folds back to back, and a restore up
to 247 cycles beside three other engines that save or restore while commits
from contexts run back to back (212 without the commits). The design does
not rule these cases out.
The testbench keeps asserting the allowance on every new window and
restore, so a test that reaches one of them fails. The load checker also
asserts the four soft bounds on every soft window.

The scheduler counts a commit without an engine up to its commit cycle,
which the context lane reaches at most 7 cycles after the last word (the
third cycle at the earliest, and four more while the other lanes go first).
It so takes 59 + 7 = 66 cycles from request to commit cycle
(``HB_SCHED_COMMIT_COST``).

Release 1.0 granted the banks round robin among all saves and restores,
with the commits without an engine last. Its bounds were 307 cycles for a
save and 187 for a restore, and its scheduler constants used a save of 197
and a restore of 181 as measured then. The constants are now computed from
the bounds above (see Deadline guard).

The overlapped cases below were measured by the tests named on release 1.0,
with the commits without an engine last on the banks.

.. list-table::
   :header-rows: 1

   * - Case
     - Cycles
     - Test
   * - new window, save, restore alone
     - 37, 80, 83
     - ``top_one_stream_144``, ``top_preempt_resume``
   * - commit from a context, never-dispatched commit, alone
     - 53, 54
     - ``top_truncate_preempted``, ``top_truncate_waiting``
   * - two saves together
     - 112 each
     - ``top_save_beside_restore``
   * - a save beside a restore
     - save 128, restore 94
     - ``top_save_beside_restore``
   * - four new windows dispatched within 9 cycles (one dispatch every
       third cycle), beside input traffic
     - 80 to 93
     - ``top_four_loads``
   * - a restore on the old copy of a class beside a new window on the new
       copy
     - restore 83, new window 42
     - ``top_restore_old_copy``
   * - a commit from a context beside a restore
     - commit 87, restore 83
     - ``top_ctxc_beside_restore``

Commit
~~~~~~

The commit unit has five lanes, one per engine and one for the context
manager, each with its own output-buffer bank of four frame slots. An engine
lane's bank is a single-port 256x64 macro, and the context lane's bank is
built from two two-port 256x32 macros side by side (see the output reader
below). A lane reads the committed decision of rounds 0
to 3 in the packed format, one word per variable cycle b (36 words, engine
words 0x5C0 + b), writes it and
the header into a free slot of its bank and releases its engine after the
last word. The commit effects of a window (carry, ring release, reference
release, counters and interrupt causes) take effect in one commit cycle,
arbitrated round robin between lanes. It writes round 3's measurement
decisions as the stream's carry, except for a never-dispatched window whose
carry the context manager has already folded. Frames leave in commit order,
so frames of one stream leave in window order. A lane whose bank is full
holds its engine, and the consumer's backpressure holds engines only in that
case. With a free slot, a window is committed at most 64 cycles
(``HB_HANDOVER_MAX``) after its engine reports done, even when all four
engines finish in one cycle.

Slot s of a bank holds the header at word 64 s and packed word b at word
64 s + 1 + b. A lane uses its four slots as a ring. It writes its window
into the slot after its newest committed frame, and the slot joins the
committed frames in the commit cycle. A window that leaves without a frame
leaves the ring as it was, so the lane's next window writes the same slot
again. Both kinds of lane share one slot module (``hb_cmt_slot``), which
also catches the carry from round 3 as the words pass into the bank.

A lane asks for its commit cycle once its last word is in the bank. The
arbiter registers the window it picks, and the next cycle is the commit
cycle, in which the stream is checked again, the late flag is sampled and
the header is written. A lane keeps asking until its commit cycle, which
comes at most five cycles after it first asks, because the round robin picks
each of the other four lanes at most once ahead of it. With no other lane
waiting a window is committed 43 cycles after its engine reports done, and
when all four engines finish in one cycle the last of them is committed after
46 cycles.

The late flag is the scheduler's ``stream_late`` bit of the window's stream
in the commit cycle. That bit is set while the stream's oldest window is
past its deadline, that is, in every cycle after the cycle of the deadline.
The truncated flag comes from the window's result. A window with either flag
is a miss. It adds one to ``MISSES``, logs ``DEADLINE`` with its window
sequence and raises ``IRQ_STATUS.DEADLINE``. The scheduler truncates a
window early enough for its commit to come by the deadline, so a truncated
window normally has the truncated flag without the late flag. Output
backpressure that holds a frame slot makes a window late, and so does the
commit lane when more windows need it than its spacing allows (below a
``PERIOD`` of 546 cycles, see Deadline guard).

The context manager hands a window to the context lane before it has read
the window's decision from the context memory. If one of those reads then
fails its owner check, the context manager pulses ``ctxc_drop`` and the
window is dropped. The lane asks for its commit cycle at once and ignores
the window's words that come after the drop, and the commit cycle retires
the window like a discard: no frame, no carry, no ring release, no counter
change and no log entry or halt from the commit unit. The reference release
(while the stream keeps its epoch) and the commit-done to the scheduler are
still given, so the context manager sends the scheduler no drop of its own
for that window, while it logs ``TAG_MISMATCH`` and halts the stream itself.

The commit cycle reads the drop input directly, so a drop is honoured from
the cycle after the hand-over up to and including the window's commit
cycle, and a frame from the context lane is committed only once its last
word is in the bank and no drop has come. The earliest commit cycle is the
third cycle after the cycle of the window's last word, so the context
manager must give a drop by then. After a drop it may stop sending the
window's words, and it offers its next window only once the words it does
send have ended. A dropped window leaves the lane within 8 cycles.

The output reader reads the header and the 36 words of the oldest committed
frame into one of two expansion buffers, in natural qubit and check order,
while the other buffer sends its frame through a four-beat FIFO. On an
engine lane's bank the lane's writes have priority, and the reader waits
while the lane writes. The context lane's bank has a write port for the lane
and the header and a read port for the reader, so the reader never waits for
it. That lane can commit every 54 cycles, and the 37 writes and 37 reads of
each frame would not fit one port in that time. The macros do not order a
read and a write of the same address, which cannot happen here because the
lane writes only a slot that holds no unread frame. Reading a frame takes
37 cycles at the least, and the next frame's reads start 41 cycles after
the first read of the one before, so full-size frames sent back to back
have a few idle cycles between them, while the beats of one frame always
follow each other as fast as ``m_axis_tready`` allows.

Isolation
~~~~~~~~~

Every stream has an epoch number, advanced each time it is enabled. Every
window, table reference, engine, context and frame carries the stream and
epoch, so a window of an old epoch can never write a carry, release ring
rounds or emit a frame for the new one. A mismatch suppresses the access,
aborts the window without a frame, logs an error and raises the interrupt.

Verification reading of the targets
-----------------------------------

A stream's share is its fraction of all engine iterations executed in an
80,000-cycle interval, and its weighted share is w divided by the sum of the
weights of the saturated streams. The target is read literally, so each
stream's share stays within 3% of its own weighted share in every interval.
The fairness run also prints the deviation in percentage points, each
stream's share over the whole run, which must also be within 3%, and
every interval in which a heavier stream got fewer iterations than a
lighter one, which must never happen. It reports the engine time spent idle
while a window could have been dispatched, which must be zero beyond the
scheduler's decision latency. All of these are measured over 2,000 windows
by ``make perf-fairness`` and over three intervals by ``top_fairness`` in
``make test``.

Whole legs put a floor under the per-interval deviation. A stream is served
in legs of L = 8 iterations, so in a fixed interval it completes a whole
number of legs, give or take the parts of the two legs that the interval
boundaries cut, and those two parts add up to one leg only when the legs
fall evenly. A stream due d iterations in an interval therefore cannot come
closer to d in every interval than the distance from d to the nearest
multiple of L. In the fairness run the engines complete about 3,600 to
3,750 iterations per interval among weights that sum to 60, so d is about
60 w to 62 w:

.. list-table::
   :header-rows: 1

   * - Weight
     - Due per interval
     - Distance to whole legs
     - Floor
   * - 1
     - 60 to 62
     - 2 to 4
     - 3.2% to 6.7%
   * - 2
     - 120 to 125
     - 0 to 3
     - 0 to 2.4%
   * - 4
     - 240 to 250
     - 0 to 4
     - 0 to 1.6%
   * - 8
     - 480 to 500
     - 0 to 4
     - 0 to 0.8%

Only weight 1 has a floor near the 3% target. The deviations measured are
compared with this floor, and a weight that misses the target is listed as
a known issue with its best figure and this floor.

The floor counts only how the iterations due fall between whole legs. A
stream's D also moves over a whole leg and a quantum in every turn, and an
interval boundary can fall anywhere in that move (see Shares under
saturation). Over many intervals the worst deviation of a weight therefore
comes close to (8 + Q w) / d, with d the iterations due to one of its
streams in an interval. In the fairness run with Q = 2 that is about 16%,
9.8%, 6.6% and 4.9% at weights 1, 2, 4 and 8. One leg of 8 iterations alone
is 13% of the due at weight 1, 6.6% at weight 2 and 3.3% at weight 4. At
those weights the target can be met in every interval only where the
interval boundaries happen to fall at the same point of each stream's turn.

The deadline target is read for the 15 streams at nominal load while one
stream runs never-converging windows to its cap. A window of the 15 misses
its deadline when it is truncated (it has not ended on its own by its
deadline) or when its frame is committed after its deadline, and none may
miss, including a window that itself needs the cap. The overloaded stream's
ring must stay within 12 rounds. Reading a miss as a late commit alone
would not do, because the guard commits most truncated windows by their
deadlines, and a within-share window truncated short of its cap in a burst
would pass.

The deadline run lists every nominal miss with the iterations the window
had done, and repeats with the overloaded stream's windows ending at once.
That second run is a diagnosis, not a pass. The misses it shares with the
first are those that the one-phase bursts cause alone, and they are counted
and listed as a known issue. A miss found only with the stream overloaded
is one that the overloaded stream adds, and the target allows none. The
misses and the ring are measured over 2,000 windows by ``make
perf-overload`` and over six windows a stream by ``top_overload``. The run
with the overloaded stream's windows ending at once is made on the
scheduler's timing model (``dv/model/hb_sched_study.py --compare``).
