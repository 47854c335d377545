Humpback-BP interface
=====================

Humpback-BP takes syndrome rounds on one AXI4-Stream input, gives
corrections on one AXI4-Stream output and is configured by a host over
AXI4-Lite. All ports are synchronous to ``clk``. Field positions are also
localparams in ``rtl/include/hb_defs.vh`` and ``rtl/include/hb_regs.vh``, and
the C header ``sw/hb_regs.h`` is generated from the register map and the
error codes.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - 80 MHz clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low, release synchronized inside
   * - ``s_axis_tvalid``, ``s_axis_tready``
     - in, out
     - 1
     - syndrome input handshake
   * - ``s_axis_tdata``
     - in
     - 64
     - syndrome beat
   * - ``s_axis_tlast``
     - in
     - 1
     - last beat of a round packet
   * - ``s_axis_tdest``
     - in
     - 4
     - stream ID
   * - ``m_axis_tvalid``, ``m_axis_tready``
     - out, in
     - 1
     - correction output handshake
   * - ``m_axis_tdata``
     - out
     - 64
     - frame beat
   * - ``m_axis_tlast``
     - out
     - 1
     - last beat of a frame
   * - ``m_axis_tdest``
     - out
     - 4
     - stream ID
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``, ``s_axil_ar*``, ``s_axil_r*``
     - 
     - 
     - AXI4-Lite slave: ``awaddr`` and ``araddr`` 16 bits, ``awprot`` and
       ``arprot`` 3 bits (ignored), ``wdata`` and ``rdata`` 32 bits,
       ``wstrb`` 4 bits, ``bresp`` and ``rresp`` 2 bits
   * - ``irq``
     - out
     - 1
     - level interrupt, high while any enabled cause is pending

Reset
-----

The block has one clock and one reset domain. While ``rst_n`` is low every
control flop is cleared, and ``s_axis_tready``, ``m_axis_tvalid``,
``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``,
``s_axil_bvalid``, ``s_axil_rvalid`` and ``irq`` are low. The release of
``rst_n`` passes a two-flop synchronizer, so the internal reset ends on the
second rising edge of ``clk`` after ``rst_n`` rises. The readies of the input
ports rise just after the fourth rising edge (``STATUS.READY`` then reads 1),
so the earliest transfer is taken on the fifth, and a transfer offered in any
earlier cycle simply waits for its ready.
No port accepts a transfer while the logic behind it is in reset.

A reset clears every stream (disabled, epoch 0), every class copy (empty and
invalid, so a stream can be enabled only on a class that has been
committed), the error log, the counters and the interrupt status. No SRAM
content is trusted after reset, because every ring, context and copy has a
valid bit that the reset clears. An asserted ``rst_n`` in mid-traffic drops
every packet and frame in flight, and a frame cut short is not completed.

Syndrome input
--------------

Each syndrome round of one stream is one packet. Packets are not
interleaved. ``s_axis_tdest`` holds the stream ID on every beat.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Content
   * - 0 (header)
     - ``[3:0]``
     - stream ID
   * - 
     - ``[31:16]``
     - round sequence number
   * - 
     - other bits
     - reserved, ignored
   * - 1 .. ceil(m/64)
     - bit i of beat w+1
     - raw syndrome of base check 64w + i, with bits at or above m ignored

m is the base check count of the class that the stream selects, so a full
size round is 4 beats. A class with no valid active copy has m = 0, so its
packets are the header alone. ``s_axis_tlast`` is set on the last beat.

A stream whose bit in ``INPUT_MODE`` is set takes soft round packets. These
have the same header and syndrome beats, followed by ceil(m/16) confidence
beats that give each check the 4-bit confidence code of its readout.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Content
   * - 1 + ceil(m/64) + j
     - ``[4i+3:4i]``
     - code of base check 16j + i, with codes of checks at or above m ignored

A full-size soft round is 13 beats (the header, 3 syndrome beats and 9
confidence beats), and ``s_axis_tlast`` is set on the last confidence beat.
For example, a soft stream of a class with m = 36 sends 5 beats: the header,
one syndrome beat and three confidence beats, where codes 36 to 47 of the
last beat are ignored. The mode is looked up at the header together with the
class.

Input processing
~~~~~~~~~~~~~~~~

The first accepted round after a stream is enabled starts its sequence,
whatever its number, with an all-zero previous syndrome and carry. Every
later round is expected to carry the previous accepted number plus 1,
modulo 65,536. Let g be the received number minus the expected one, modulo
65,536.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
     - Error log code
   * - stream enabled, not halted, g = 0, ring has room
     - round stored, events = raw XOR previous raw
     - none
   * - g = 1 .. 4, ring has room for g + 1 rounds
     - g missing rounds stored with zero events and their erasure flags set,
       then the round itself, with the previous raw syndrome standing in for
       each missing round
     - ``GAP`` (detail g)
   * - g = 5 .. 65,535 (a longer gap, or a stale or duplicate number)
     - packet dropped and stream halted, so every later packet of the
       stream is dropped until the host disables and re-enables it
     - ``SYNC_LOST`` (detail g), interrupt cause ``SYNC_LOST``
   * - stream halted
     - packet dropped
     - ``HALTED``
   * - stream disabled
     - packet dropped
     - ``DISABLED``
   * - ``s_axis_tdest`` differs from the header's stream on any beat
     - packet dropped
     - ``BAD_TDEST`` (detail: TDEST of the first differing beat)
   * - ``s_axis_tlast`` not exactly on the stream's last beat, which is beat
       ceil(m/64) for a hard stream and beat ceil(m/64) + ceil(m/16) for a
       soft one
     - packet dropped up to and including the beat with ``s_axis_tlast``
     - ``BAD_LENGTH`` (detail: beats received, at most 255)
   * - ring has no room
     - packet dropped, expected number unchanged
     - ``RING_FULL``

The stream field of every log entry is the header's stream. A dropped packet
also counts in the ``DROPPED`` register. One packet gives at most one entry,
for the first case that applies in this order: bad length, bad TDEST,
disabled, halted, sync lost, ring full, gap. The detail of ``BAD_LENGTH``
counts the beats from the header to the beat with ``s_axis_tlast``, both
included, so a hard round packet of full size on a soft stream is logged
with detail 4 and a soft one on a hard stream with detail 13. A packet is
decided on its last beat with the stream state looked up at its header, and
a packet during which its stream is enabled or disabled is dropped as
``DISABLED``.

``s_axis_tready`` never depends on the state of a stream. It may be low in a
cycle in which the syndrome SRAM serves an engine load, and an input beat
waits for at most 3 cycles for it.

A stream's ring holds 16 rounds. A window of the stream is ready when its 8
rounds are stored, and window w covers rounds 4w to 4w+7 counted from the
first round after enable. Rounds 4w to 4w+3 are released when window w is
committed. The codes of a soft round are kept in the same ring slot and
released with it. The codes of a missing round read as zero, and its erasure
flag makes them unused. With rounds at the programmed period the ring never holds more
than 12 rounds.

Correction output
-----------------

Each committed window gives one frame on ``m_axis``. ``m_axis_tdest`` holds
the stream on every beat and ``m_axis_tlast`` marks the last beat. Frames are
not interleaved, and the beats of a frame follow each other as fast as
``m_axis_tready`` allows.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Content
   * - 0 (header)
     - ``[3:0]``
     - stream ID
   * - 
     - ``[31:16]``
     - window sequence number w, modulo 65,536
   * - 
     - ``[39:32]``
     - iterations over all legs (0 to 200)
   * - 
     - ``[44:40]``
     - legs started
   * - 
     - ``[47:45]``
     - solutions found (0 to 4)
   * - 
     - ``[48]``
     - unconverged
   * - 
     - ``[49]``
     - erasure: any of the window's 8 rounds was missing
   * - 
     - ``[50]``
     - late: the window's commit cycle came after the cycle of its deadline
   * - 
     - ``[51]``
     - truncated: the window was ended at its deadline (see below)
   * - 
     - ``[63:56]``
     - erasure flag of each of the window's rounds 0 to 7
   * - 
     - other bits
     - 0
   * - then for each committed round t = 0..3: ceil(n/64) data beats
     - bit i of data beat w
     - correction of data qubit 64w + i for round t (1 = flip), 0 at or above n
   * - and then ceil(m/64) measurement beats
     - bit i of measurement beat w
     - measurement flip of base check 64w + i in round t, 0 at or above m

A full-size frame is 33 beats. While a frame slot is free, a window is
committed at most 64 cycles after its engine finishes, even when all four
engines finish in one cycle. The late flag is sampled in the commit cycle. A
window whose context fails an owner check gives no frame, also when the
check fails after the commit unit has taken the window. The detail of
``INTEGRITY``, ``TAG_MISMATCH`` (raised at commit) and ``DEADLINE`` entries
is the window sequence number. The late and truncated flags are timing flags
and are left out of every bit-exact comparison. Frames of one stream leave
in window order. The order of frames of different streams is free.

A window still unfinished when its truncation point passes is truncated and
committed with the truncated flag. The truncation point lies ahead of the
deadline by the time the window's commit needs (Scheduler in the
microarchitecture), so a truncated window is normally committed by its
deadline with the late flag clear. The late flag marks a commit after the
deadline. Output backpressure can cause it, and so can the commit lane when
more windows need it than its spacing allows. This can happen with
``PERIOD`` below 546 cycles (282 with one window per stream). A window that was
running ends at its next iteration boundary and
carries its best decision so far. A preempted window carries the decision it
had kept when it was preempted. A window that never reached an engine
carries a zero correction, the unconverged flag and 0 iterations, legs and
solutions, and its events of rounds 0 to 3 are folded into the carry of the
next window, so that the consumer's frame stays right. Any of these without
a kept solution also has the unconverged flag. Every committed window with
the truncated flag, the late flag or both counts once in ``MISSES``, logs
``DEADLINE`` and sets ``IRQ_STATUS.DEADLINE``. When the boundary at which a
truncation would end a running window is also where the window ends on its
own (its scan there ends it converged, with S solutions or at its cap), the
window's own end wins. The frame then carries the flags of that end, with
the unconverged flag only when the window ended at its cap without a
solution, the truncated flag clear, and the late flag as the commit cycle
decides.

A converged frame's corrections reproduce the window's committed events. For
every real check c and round t = 0..3, the parity of the data corrections of
round t on the check's qubits, XOR the measurement flips (c, t) and (c, t-1)
(the carry for t = 0), equals e(c, t).

Registers
---------

Every register is 32 bits, and address bits 1 and 0 are ignored. A
write-only register reads 0 with OKAY. Only full-word accesses are
supported, so a write with ``wstrb`` other than ``4'hF`` is refused. Every
refused write returns SLVERR and changes nothing. A read of an unmapped
address returns SLVERR and 0, and a write to an unmapped or read-only
address returns SLVERR. These refusals and a partial write are not logged.
The slave takes one write and one read at a time, and the write address
and data may arrive in either order.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x48425031
     - block identifier
   * - 0x0004
     - ``STATUS``
     - RO
     - 0
     - ``[0]`` READY, ``[7:4]`` engine busy
   * - 0x0008
     - ``IRQ_STATUS``
     - W1C
     - 0
     - ``[0]`` ERROR, ``[1]`` SYNC_LOST, ``[2]`` DEADLINE, ``[3]`` UNCONV,
       ``[4]`` INTEGRITY, ``[5]`` LOG_OVERFLOW
   * - 0x000C
     - ``IRQ_ENABLE``
     - RW
     - 0
     - one enable per cause
   * - 0x0010
     - ``ERRLOG``
     - RO, pops
     - 0
     - ``[31]`` valid, ``[28:24]`` code, ``[19:16]`` stream, ``[15:0]``
       detail
   * - 0x0014
     - ``ERRLOG_LEVEL``
     - RO
     - 0
     - ``[4:0]`` entries, ``[8]`` overflow
   * - 0x0018
     - ``COUNTER_CLEAR``
     - WO
     - 
     - ``[15:0]`` clear every counter of the streams set in the mask
   * - 0x001C
     - ``DROPPED``
     - RO
     - 0
     - dropped input packets, saturating
   * - 0x0020
     - ``CLASS_COMMIT``
     - WO
     - 
     - ``[1:0]`` class whose shadow copy is committed
   * - 0x0024
     - ``INPUT_MODE``
     - RW
     - 0
     - ``[15:0]`` bit s set: stream s takes soft round packets
   * - 0x0040 + 4c
     - ``CLASS_STATUS``
     - RO
     - 0x000000F0
     - ``[0]`` commit busy, ``[1]`` index of the active copy, ``[2]`` active
       copy valid, ``[7:4]`` result of the last commit, ``[8]`` shadow copy
       referenced

The input mode of a stream can only change while the stream is disabled. An
``INPUT_MODE`` write that would flip the bit of a stream whose ``ENABLE`` is 1
is refused with SLVERR, changes no bit at all and is logged as
``MODE_REFUSED``. A write that flips only bits of disabled streams is taken
whole. For example, with only stream 3 enabled and ``INPUT_MODE`` at 0x0000,
a write of 0x00F0 is taken and a write of 0x00F8 is refused. Bits 31 to 16
must be 0, else the write is refused as ``BAD_VALUE``. When both refusals
apply, ``BAD_VALUE`` is logged.

Per-stream registers
~~~~~~~~~~~~~~~~~~~~

Stream s has a block at 0x0100 + 0x20 s.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``ENABLE``
     - RW
     - 0
     - ``[0]`` enable
   * - 0x04
     - ``CLASS``
     - RW
     - 0
     - ``[1:0]`` code class
   * - 0x08
     - ``WEIGHT``
     - RW
     - 1
     - ``[3:0]`` weight, 1 to 8
   * - 0x0C
     - ``CAP``
     - RW
     - 200
     - ``[7:0]`` iteration cap, 1 to 200
   * - 0x10
     - ``SOLUTIONS``
     - RW
     - 1
     - ``[2:0]`` S, 1 to 4
   * - 0x14
     - ``PERIOD``
     - RW
     - 4000
     - ``[23:0]`` round period in cycles, at least 1
   * - 0x18
     - ``SEED``
     - RW
     - 0
     - ``[31:0]`` seed of the gamma hash
   * - 0x1C
     - ``SSTATUS``
     - RO
     - 0
     - ``[0]`` enabled, ``[1]`` halted, ``[2]`` window in flight, ``[15:8]``
       epoch

A value outside the stated range is refused with SLVERR and logged as
``BAD_VALUE``. The range covers the whole word, so ``ENABLE`` takes 0 or 1,
``CLASS`` and ``CLASS_COMMIT`` 0 to 3, and ``PERIOD`` 1 to 0xFFFFFF. A
``CLASS`` write that names a class without a valid active copy is refused
with ``CLASS_REFUSED`` even while the stream is disabled. Class, cap, S and
seed are read by a window at its dispatch, and the weight at each dispatch
and each commit of the stream's window. The period sets the deadline of
windows that become ready after the write.

Per-stream counters
~~~~~~~~~~~~~~~~~~~

Stream s has a block of read-only 32-bit counters at 0x0400 + 0x20 s. Every
counter wraps.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Counts
   * - 0x00
     - ``WINDOWS``
     - committed frames
   * - 0x04
     - ``ITERATIONS``
     - complete iterations executed for the stream
   * - 0x08
     - ``PREEMPTIONS``
     - windows stopped at a leg boundary and saved
   * - 0x0C
     - ``MISSES``
     - windows committed truncated or late
   * - 0x10
     - ``UNCONVERGED``
     - windows committed with the unconverged flag

Per-class registers
~~~~~~~~~~~~~~~~~~~

The host writes the shadow copy of class c through a parameter block at
0x0800 + 0x40 c, a soft prior table at 0x0A00 + 0x40 c and a schedule window
at 0x4000 + 0x1000 c. Reads return the shadow copy.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Fields
   * - 0x00
     - ``SIZE``
     - ``[7:0]`` m, ``[24:16]`` n
   * - 0x04
     - ``OFFSET``
     - ``[3:0]`` check offset
   * - 0x08
     - ``GAMMA0``
     - ``[5:0]`` gamma of leg 0
   * - 0x0C
     - ``LEGLEN``
     - ``[6:0]`` leg length, 8 to 64 (a write outside this range is refused
       with ``BAD_VALUE``)
   * - 0x10 + 4i
     - ``PRIOR`` i = 0..3
     - binary32 probability when written, ``[8:0]`` converted prior when
       read
   * - 0x20 + 4i
     - ``GAMMA_TABLE`` i = 0..3
     - entry 4i + j in ``[8j+5:8j]``
   * - soft prior table 4k
     - ``SOFT_PRIOR`` k = 0..15
     - binary32 probability when written, ``[8:0]`` converted prior when
       read
   * - schedule window 0x20 b + 4 j
     - row b = 0..35, word j = 0..7
     - bits ``[32j+31:32j]`` of schedule row b

A write to ``SIZE``, ``OFFSET``, ``GAMMA0`` or ``GAMMA_TABLE`` ignores the bits
outside the fields, and a read returns the fields alone. The ``LEGLEN`` range
covers the whole word.

A write to a shadow copy that a window still references is refused and
logged as ``COPY_BUSY``. A window references the copy it took at its
dispatch until it is committed or retired, also while it is stopped, saved
or waiting to resume. A prior that is NaN, negative or above 1.0 is
refused and logged as ``PRIOR_INVALID``.

``SOFT_PRIOR`` k is the error probability of a measurement whose confidence
code is k, and it is converted exactly like ``PRIOR``. Soft windows of the
class take their measurement priors from the table, and hard windows ignore
it (Code tables in the microarchitecture). The table is part of the
copy, so it is committed with ``CLASS_COMMIT`` and applies to windows
dispatched after the commit. It is not part of the graph, so a commit that
changes only the table passes while an enabled stream selects the class.

Committing a class
~~~~~~~~~~~~~~~~~~

Writing c to ``CLASS_COMMIT`` starts the commit check of class c's shadow
copy, and ``CLASS_STATUS[c].busy`` is set until it ends. If the check passes
the shadow copy becomes active and the old active copy becomes the shadow.
Otherwise the copies keep their roles, the result code says why, and
``COMMIT_REFUSED`` is logged.

.. list-table::
   :header-rows: 1

   * - Result
     - Meaning
   * - 0
     - committed
   * - 1
     - two ports select one bank in one variable cycle
   * - 2
     - a lane above 5 or an address above 23
   * - 3
     - a word of slots 0 to 5 is covered other than exactly once
   * - 4
     - the graph (m, n, schedule or types) differs from the active copy's and
       an enabled stream selects the class
   * - 5
     - m, n or the leg length out of range (n a multiple of 8 from 8 to 288,
       m a multiple of 4 from 4 to 144, leg length 8 to 64)
   * - 15
     - no commit since reset

When several results apply, the first in the order 5, 2, 1, 3, 4 is
reported. The graph comparison covers m, n and bits 239 to 0 of every
schedule row, so the reserved bits never count. The check reads every
schedule word of the shadow copy and of the four active copies, and a
passed commit then sends the copy's schedule to the engines if the host has
written the copy since reset or since its last passed commit, whichever is
later. ``CLASS_STATUS[c].busy`` therefore reads 1 for 724 cycles from the
cycle after the code tables take the request, or for 871 cycles when the
schedule is sent. While a commit runs, host accesses to the registers of
every class and writes to ``ENABLE`` and ``CLASS`` are held (their response
comes after the commit) rather than refused, so a stream can never be
enabled on a class in the cycle its graph changes. A commit request while a
commit is busy is refused with SLVERR and is not logged.

The class registers reset to 0, so a shadow copy must be written before it
can be committed. The schedule window is SRAM and a reset does not clear it,
so a schedule word reads an undefined value until it is first written after
the reset.

Errors
------

Every error pushes one entry into a 16-entry log and sets
``IRQ_STATUS.ERROR``. An error raised by a host access holds the stream of
the register in its stream field for a per-stream register and 0 for any
other, and the byte address in its detail. ``COMMIT_REFUSED`` has stream 0
and the result code as its detail. A window committed with the unconverged
flag sets ``IRQ_STATUS.UNCONV``, and one committed truncated or late sets
``IRQ_STATUS.DEADLINE``. Reading ``ERRLOG`` pops the oldest entry, and a
read of an empty log returns 0.

Each source of errors has a 4-entry queue in front of the log, and an entry
that finds its queue full is counted as a log overflow. A push into a full
log is dropped and sets the overflow flag and ``IRQ_STATUS.LOG_OVERFLOW``.
The overflow flag clears when the host writes 1 to
``IRQ_STATUS.LOG_OVERFLOW``.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Raised by
   * - 1
     - ``BAD_TDEST``
     - input packet, see above
   * - 2
     - ``BAD_LENGTH``
     - input packet
   * - 3
     - ``RING_FULL``
     - input packet
   * - 4
     - ``GAP``
     - input packet accepted with missing rounds
   * - 5
     - ``SYNC_LOST``
     - input packet, the stream halts
   * - 6
     - ``DISABLED``
     - input packet for a disabled stream
   * - 7
     - ``HALTED``
     - input packet for a halted stream
   * - 8
     - ``CLASS_REFUSED``
     - ``CLASS`` write to a class of another graph while enabled, or to a class
       with no valid active copy
   * - 9
     - ``COPY_BUSY``
     - write to a referenced shadow copy
   * - 10
     - ``PRIOR_INVALID``
     - ``PRIOR`` or ``SOFT_PRIOR`` write
   * - 11
     - ``COMMIT_REFUSED``
     - commit check (detail: result code)
   * - 12
     - ``TAG_MISMATCH``
     - a memory access whose stream tag differs from the owner of the
       region. The access is suppressed and the window aborted without a
       frame.
   * - 13
     - ``INTEGRITY``
     - an invalid message or prior tag in an engine. The window is aborted
       without a frame.
   * - 14
     - ``ENABLE_REFUSED``
     - enable of a stream whose old window is not yet retired, or whose class
       has no valid active copy
   * - 15
     - ``DEADLINE``
     - a window committed truncated or after its deadline
   * - 16
     - ``BAD_VALUE``
     - register value out of range
   * - 17
     - ``MODE_REFUSED``
     - ``INPUT_MODE`` write that flips the bit of an enabled stream

Streams
-------

Writing 1 to ``ENABLE`` of a disabled stream advances its epoch, clears its
ring, previous syndrome, carry and sequence, and enables it. Writing 1 to an
enabled stream, halted or not, has no effect. Writing 0 disables it at once.
Its input is then dropped and its window is retired, a running one at its
next iteration boundary, a preempted or waiting one at once, and one being
saved when its save ends. Frames already in the output
buffer still leave. An enable is refused until the old window is retired
(``SSTATUS[2]``, window in flight, reads 0).

A stream halted by ``SYNC_LOST``, ``TAG_MISMATCH`` or ``INTEGRITY`` stays
enabled and reads 1 in ``SSTATUS[1]``. Its window is retired without a frame
as for a disable, and so are the windows it has waiting. For example, when
``SYNC_LOST`` is logged 300 cycles after a window became ready, the window
leaves its engine at its next iteration boundary. ``ITERATIONS`` keeps the
iterations it ran, and ``WINDOWS`` does not count it. The host disables and
enables the stream to start a new sequence.

While a stream is enabled, its class may change only to a class whose active
copy has the same graph, and the change applies from the next window
dispatch. A class change to another graph goes through disable and enable.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - host write to a class copy while a window references it
     - refused with SLVERR (``COPY_BUSY``), and the window keeps the copy it
       had at dispatch
   * - commit of a class while an engine loads that class
     - The load completes from the copy it latched at dispatch, and the
       commit applies from the next dispatch. When a commit and a dispatch
       fall in one cycle, the dispatch takes the copy that was active before
       the commit.
   * - disable in the middle of a window
     - the window is retired without a frame as above
   * - enable while the old window is in flight
     - refused (``ENABLE_REFUSED``)
   * - counter read while it increments
     - the read returns the value before that cycle's increment, and the
       increment is kept
   * - counter clear while it increments
     - the counter holds that cycle's increment after the clear
   * - error log push and pop in one cycle
     - both take effect, and a push into a full log with a pop in the same
       cycle is kept
   * - two engines finishing in one cycle
     - both frames are committed in either order, each within the bound
       given under Correction output
   * - disable of a stream whose window is being truncated
     - a disable before the commit cycle retires the window without a
       frame, and a frame committed before the disable still leaves
   * - disable of a stream whose window is preempted
     - the saved context is discarded at once and the stream is retired
   * - weight write while the stream's window runs or is preempted
     - applies from the stream's next dispatch, including a resume, or from
       the commit of the window, whichever comes first
   * - stop request and the end of the window in the same leg
     - the window ends as it would have, and no preemption is counted
   * - ingest and an engine load on the syndrome SRAM
     - The load's reads go first for up to 3 cycles, then the beat. A load
       reads only complete rounds, so the order does not change any result.
   * - loads, saves and restores on several engines at once
     - They share the context memory, the syndrome SRAM and the code tables
       cycle by cycle, with the saves and restores of the four engines in
       one round robin on the context memory. Counted from the dispatch, or
       from the release of the engine when it was dispatched to a stopped
       engine, a new window starts within 206 cycles and a restored window
       resumes within 247, and a save is released within 356 cycles of the
       stop (Context memory in the microarchitecture). The 200-cycle load
       allowance holds for a new window unless never-dispatched windows are
       committed back to back beside four loads and a saturated input, and
       for a restore unless the three other engines save or restore beside
       it.
   * - a commit of a truncated window beside a load, save or restore
     - the commit goes first on the context memory and the syndrome SRAM,
       and the others wait for it (bounds in Context memory in the
       microarchitecture)
   * - two errors in one cycle
     - both are logged, in an order that is free
