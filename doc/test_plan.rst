Humpback-BP test plan
=====================

We verify Humpback-BP against one transaction-level reference model, written
in Python from the microarchitecture and interface specifications without
reading the RTL. Every expected value in a test comes from that model
or from a GF(2) check of the design's own output against the events it was
given, never from an earlier run of the design. Where the model and the RTL
disagree, the specifications decide which one is fixed.

In the tables below, *M* stands for the *Humpback-BP microarchitecture*
specification and *I* for the *Humpback-BP interface* specification, each
followed by the section title. *Review* refers to the entries of the
*Design review* document.

Testbenches
-----------

Reference model
~~~~~~~~~~~~~~~

The model in ``dv/model`` is bit-exact for everything an engine writes: edge
words, marginals, decisions and result fields. Above the engine it works at
transaction level. It predicts ingest, windows, carries, frames, error-log
entries, counters and the interrupt status, and it estimates timing only as
far as needed to keep every ring at 12 rounds or fewer. The galois package
checks over GF(2) that converged corrections reproduce their events, and
``hb_float.py`` is the floating-point sum-product decoder used by the
accuracy run.

Each test is a JSON scenario in ``dv/tests/cases``. The command

.. code-block:: sh

    python3 dv/model/hb_vectors.py dv/tests/cases/eng_zero.json -o build/vectors/eng_zero.evec

writes the vector file into the build folder. A name starting with ``eng_``
gives engine vectors (``.evec``) and ``top_`` gives top-level vectors
(``.tvec``). A scenario states what it is meant to show (for example a
solution on the last iteration of a leg), and the generator exits non-zero
when the model does not show it. Seeds that were searched for are written
into the scenario files, so a run never searches.

Engine testbench
~~~~~~~~~~~~~~~~

``hb_eng_tb`` holds one ``hb_eng``. For each case it broadcasts the schedule
into the slot of the window's class copy (once, as long as the slot holds
those rows), writes the syndrome, window and class words through the access
port, pulses start and waits for done under a watchdog. It then compares the
result fields, the 72 committed decision words and, where the case asks for
them, the C2V and V2C banks and the marginals after given iterations. It
also measures the longest interval between two iterations of a leg and
prints it, so that ``make test`` can check the 72-cycle iteration budget. A
case may also give the largest number of cycles allowed from start to done
(``EXPECT_MAX_CYCLES``).

Top-level testbench
~~~~~~~~~~~~~~~~~~~

``hb_top_tb`` holds ``hb_top`` and behavioural models of the three outside
devices:

* An AXI4-Lite host issues the scenario's register writes, reads and waits
  in order, with address and data in random order and random ready delays
  on the responses. A group of accesses can also go out on five
  independent channels. The write data then comes before, with or after its
  address, the next write or read is offered while one is still open, reads
  are issued while a write is open, and B and R see seeded ready delays. A
  read of a register that its own group writes may return the old or the
  new value, because the interface leaves that order open.
* A readout controller sends each stream's rounds at its period with seeded
  jitter (leaving out the rounds the scenario drops) and plays raw packets
  at fixed cycles.
* A correction consumer takes frames with seeded backpressure, at a ready
  rate the scenario may set, and occasional long stalls.

The scoreboard compares each stream's frames in order against the scenario,
with the late and truncated bits (header bits 50 and 51) masked unless the
scenario asks for them (``CHECK_LATE``, ``CHECK_TRUNC``). At the end
the testbench drains ``ERRLOG`` and compares the entries with the expected
ones as a multiset. The received frames are written to a file, and the model
checks every converged one over GF(2) against the scenario's own events,
with the carry taken from the previous received frame of the stream.

Three scenarios run a second time with ``rst_n`` asserted in the middle of
the traffic. That pass checks that every output named in the interface's
reset section is low during reset, offers a transfer on every port from the
first cycle after the reset ends, and then runs the whole scenario again.

Stop, truncation and trace records
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Engine vectors can raise the engine's requests at an iteration tick. A
truncated case lists one ``EXPECT_RESULT`` (with a sixth field, the truncated
bit) and its ``EXPECT_COMMIT`` words per allowed end, and the testbench takes
the one whose iteration count the engine reports.

.. list-table::
   :header-rows: 1

   * - Record
     - Meaning
   * - ``STOP_REQ <k>``
     - pulse ``eng_stop_req`` once k iterations are complete
   * - ``EXPECT_STOP <iterations> <legs> <solutions>``
     - The engine stops with these result fields. The 36 marginal rows and
       the 36 rows of the committable kept decision are read through the
       wide context port, and the four relay state words through the access
       port.
   * - ``EXPECT_NO_STOP``
     - the window ends in the leg of the request and the engine never stops
   * - ``EXPECT_SAVE <addr> <data> <mask>``
     - expected save word under a mask, named by its word in a 64-bit view:
       lane l of marginal row b at 0x100 + 64 l + b, half h of decision row b
       at 0x400 + 2b + h (best solution) or 0x480 + 2b + h (best
       unconverged)
   * - ``SCRUB_W <addr> <data>``
     - load of another window, run to done between the save and the restore
   * - ``SCRUB_WX <row> <data>``
     - a code row of that window, written on the wide port beside the save
       while the engine is stopped (the restore then writes the stopped
       window's own ``WX`` rows again after its context rows)
   * - ``SCRUB_RESULT <iterations> <legs> <solutions> <unconverged> <zero>``
     - result fields of that window from the model, checked when it is done
       (a code row refused while the engine is stopped leaves it on the
       stopped window's codes)
   * - ``RESTORE_RESET``
     - ``rst_n`` is pulsed before the restore
   * - ``TRUNC_REQ <k> <delay>``, ``ABORT_REQ <k> <delay>``
     - pulse the request the given cycles after k iterations are complete
   * - ``EXPECT_ABORT``
     - the engine leaves RUNNING within 208 cycles with at most one more
       iteration, and goes idle at once or through DONE and a release

The top-level testbench traces unit ports for these tests through
``dv/tb/hb_top_trace.sv``, which binds monitors into ``hb_sched`` and
``hb_cmt`` and the owner-record injector into ``hb_ctx``.

.. list-table::
   :header-rows: 1

   * - Record
     - Meaning
   * - ``CHECK_LATE``
     - header bit 50 is compared too, for every frame
   * - ``CHECK_TRUNC``
     - header bit 51 is compared too, for every frame
   * - ``CHECK_DEADLINES``
     - every late flag is compared with the traced deadline and commit cycle
   * - ``TRUNC_WINDOW <stream> <wseq> <iterations>:<legs> ...``
     - the window's header must give one of these pairs, and the other bits
       are compared as usual
   * - ``EXPECT_PREEMPT <saves> <moved> <stream> ...``
     - at least this many saves, and resumes on another engine, summed over
       the streams
   * - ``EXPECT_HANDOVER <cycles>``
     - every window from an engine is committed at most this many cycles
       after the engine enters DONE
   * - ``EXPECT_DONE_SPREAD <cycles>``
     - four engines must enter DONE within that many cycles of each other at
       least once in the test
   * - ``WAIT_PREEMPTED <stream> ...``
     - the host waits until one of the streams has a saved window
   * - ``CORRUPT_CTX_TAG <stream>``
     - the host waits as above, then bit 0 of the stream's owner-record
       epoch (``ctx_owner_epoch_q``) is flipped once
   * - ``READ_PREEMPTIONS <stream>``
     - the host reads ``PREEMPTIONS`` and compares it with the traced saves
   * - ``READ_ITERATIONS <stream>``
     - the host reads ``ITERATIONS`` and compares it with the iteration
       ticks traced while engines ran the stream
   * - ``HALT_IN RUN <stream>``, ``HALT_IN WAIT <stream> <wseq>``
     - The stream's halted flag must rise inside a run of its window, and
       the run must then end as after ``DISABLE_IN RUN``. With ``WAIT`` the
       window must be announced before the halt and never dispatched.
   * - ``CORRUPT_CTX_TAG_HANDOVER <stream>``
     - the host waits as for ``WAIT_PREEMPTED`` and arms the flip, which
       lands in the cycle after the commit unit takes the stream's window
       from the context manager
   * - ``DISABLE_IN <kind> <stream> [<cycles>] [ABORTED] [AT_SAVE_END]``
     - The host writes 0 to ``ENABLE`` once the stream's window is in the
       activity of that kind: ``SAVE`` (an engine stopped with it),
       ``RESTORE`` (a restore dispatched), ``RUN`` (an engine running it for
       more than the given cycles), ``LOAD`` (a new window dispatched to an
       engine whose save still runs), ``CTXC`` or ``FOLD`` (a commit without
       an engine taken, from the context or of a never-dispatched window).
       After any kind but ``RUN`` the host first waits the given cycles. The
       test fails unless the disable reaches the commit unit inside that
       activity. A load must then also be beside the save of its engine, and
       a run must have begun at least 72 cycles before, end without a done
       pulse and without a stop, and complete at most one iteration after
       the disable, not counting the 8 cycles of the scheduler's decision
       latency. With ``ABORTED`` a load or a restore must end without its
       start or resume pulse, and no engine may run the stream until it is
       enabled again. With ``AT_SAVE_END`` as well, the aborted load must end
       in the first idle cycle of its engine after the save beside it, the
       cycle in which the scheduler may offer that engine again.
   * - ``CONSUMER_HOLD``, ``CONSUMER_GO``
     - the correction consumer keeps ``m_axis_tready`` low until the host
       lets it go
   * - ``RELEASE_FRAME <stream> <wseq> <offset or NOW>``
     - Once an engine holds the window in DONE, the held consumer takes
       exactly one frame, with ``m_axis_tready`` high in every cycle of it,
       at once (``NOW``) or from the cycle that puts the window's commit at
       its traced deadline plus the offset. That cycle is found with the
       cycles from a release to its commit measured at the release before,
       so an aimed release needs an earlier one. It only places the
       release, and the checks use the traced commit.
   * - ``EDGE``, ``WAIT_TICK``
     - a counter read or a clear aimed at an offset from an iteration tick
       or a commit, and a wait for a tick (see the model's README)
   * - ``PKT_AFTER_DONE``
     - a packet offered a given delay after an engine reports a window done
   * - ``EXPECT_ERRORS_MEET <n>``
     - at least n cycles in which two or more error sources push
   * - ``NEVER_STARTED <stream> <wseq>``
     - the window must never be dispatched to an engine
   * - ``WRITE_AT_BEAT <stream> <beats> <offset> <addr> <data>``
     - The host write's address and data handshake is aimed at the given
       cycles after ``s_axis`` took that beat of the stream (counted from 1).
       Both channels go out in one cycle and every ready is taken at once.
   * - ``ANNOUNCED_AT_DISABLE <stream> <wseq>``
     - the window's announcement must show at the scheduler in the first
       cycle in which its stream reads disabled
   * - ``WAIT_LOAD <stream> <wseq> <cycles>``
     - the host waits until the window is dispatched as a new window, then
       the cycles
   * - ``DISABLE_BESIDE_LOAD <disabled> <loading>``
     - The disable of the first stream must land in the load of a new
       window of the second stream, at least two cycles before that load's
       start pulse, and the load must start. The first stream's window must
       have started last on another engine.
   * - ``WAIT_HELD <stream> <cycles>``
     - the host waits until an engine has held the stream's finished window
       in DONE for that many cycles, and the window is noted as held
   * - ``EPOCH_CUT <stream> <frames>``
     - The first frames of the stream belong to its old epoch. Those from
       the held window on must not leave, and the next frame is the new
       epoch's first.
   * - ``EXPECT_BESIDE <kind>:<stream> <kind>:<stream> [OTHER_COPY or WITHIN_TWICE]``
     - two activities of different streams (``LOAD``, ``RESTORE``, ``SAVE``,
       ``CTXC`` for a commit from a context, ``FOLD`` for a commit of a
       never-dispatched window, a stream or ``*``) must overlap in time,
       with ``OTHER_COPY`` on the two copies of one class, and with
       ``WITHIN_TWICE`` each of the pair in at most twice the cycles of the
       shortest activity of its kind in the test
   * - ``EXPECT_LOADS_TOGETHER <cycles> <stream> ...``
     - window 0 of each stream must start within that many cycles of its
       ready time, the wait for its dispatch included
   * - ``TRUNC_MEETS_END <stream> <wseq> <iterations>:<legs> ...``
     - The window gives its own end (the first pair) with the truncated flag
       clear, or a cut (any other pair) with the flag set. The late flag is
       compared with the traced deadline.
   * - ``EXPECT_MEETS_END <n>``
     - at least n windows of those records end on their own after their
       engine took a truncation request
   * - ``EXPECT_LOAD_IN_SAVE <stream> <cycles>``
     - A new window of the stream is dispatched while the save on its engine
       runs, no other load, restore, save or commit without an engine
       overlaps them from the stop to the start, and the window starts
       exactly that many cycles after the release (the cycle in which the
       save ends and ``ctx_eng_release`` pulses).
   * - ``EXPECT_CODES_AT_DISABLE <stream>``
     - The disable of ``DISABLE_IN`` lands in a load or restore of the
       stream after the first of its code ring reads was taken and before
       the eighth answer returned. The reads taken after the disable and
       the answers with a tag error are printed.
   * - ``EXPECT_LOAD_RUN <span> <cycles> <beats> <stream> ...``
     - New windows of all the streams are dispatched within the span of
       cycles, each load takes at most the given cycles from its dispatch to
       its start, and ``s_axis`` takes at least the given beats while they
       load.
   * - ``EXPECT_LEG_COST <stream> <reference> <wseq>``
     - Both windows are timed from the ready time traced at the scheduler's
       ports to the first cycle ``m_axis`` offers their header. The second
       must run more legs than the reference and may take at most the
       reference's time plus ``HB_ITER_COST`` for each further iteration and
       ``HB_LEG_COST`` for each further leg, as the headers count them.
   * - ``RESET_PROBE_PKT``, ``RESET_PROBE_ERR``
     - In the pass with ``rst_n`` asserted in mid-traffic, the packet (beats
       as in ``PKT``) is offered from the first cycle after the reset in
       place of the one-beat probe. Every beat must be taken, the first on
       the fifth rising edge, and the error log must then hold exactly the
       listed entries.
   * - ``RESET_AT_BEAT <beats>``
     - the mid-traffic reset comes right after that many input beats in place
       of a random point

Bound checkers
~~~~~~~~~~~~~~

Protocol checkers sit on the ports of ``hb_top``, and every unit has a
checker that carries its own ``bind`` statement. They are concurrent
assertions, and a failing one fails the test.

A checker never applies ``$past``, ``$rose``, ``$fell``, ``$stable``,
``$changed`` or ``|=>`` to a variable declared in a generate block, because
Verilator 5.052 evaluates them from the first iteration's copy in every
iteration. Such a check keeps the history in registers of its own
iteration instead.

.. list-table::
   :header-rows: 1

   * - Checker
     - Bound into
     - What it checks
   * - ``hb_axis_chk``
     - both AXI4-Stream ports
     - ready low for four edges after reset, valid held until ready, stable
       payload
   * - ``hb_axil_chk``
     - AXI4-Lite port
     - readiness after reset, valid held and payload stable, one write and
       one read at a time, responses only after their requests
   * - ``hb_ing_chk``
     - ``hb_ing``
     - input port, ring read port, one SRAM access per cycle, ring occupancy
       and releases, windows in order from 0 after enable, each announced
       with its stream enabled in the cycle before, every dropped
       packet logged and never as a gap, the announcement lag equal to the
       cycles since the ready time, and on the code read port the fixed
       latency, the tag-error rule, no read beside a bank write and each
       round's codes as the input beats gave them, both in the round written
       into the banks and in the round read back. The read checks hold
       vacuously while ``hb_top`` keeps the port idle.
   * - ``hb_ctab_chk``
     - ``hb_ctab``
     - reference masks, no write into a referenced copy, commit busy until
       its result, broadcast, read latency
   * - ``hb_sched_chk``
     - ``hb_sched``
     - no stream on two engines, dispatch handshake, the deadline of every
       announcement from its ready time and the period of the cycle before
       (``a_push_deadline``), window queue and retirement, the engine-less
       rank against the deadline order, every truncation, engine-less
       commit and load abort at or after its point, engine-less commits in
       deadline order, no later deadline on the lane while a pair's second
       window settles (``a_engineless_pair``), a window within its share
       over its deadline stopped only for an urgent window or a waiting
       window of a heavier stream with a leg of credit
       (``a_share_only_urgent_or_owed``), no dispatch, resume or stop
       past its cut-off, the start limit of every preempted head from its
       first cycle as one, a stop still outstanding at its cut-off turned
       into a truncation in that cycle, the load-abort handshake, and a
       stream kept in the backlog up to the linger after a truncated
       window's deadline
   * - ``hb_ctx_chk``
     - ``hb_ctx``
     - handshakes and port FIFOs, no two grants on one bank, owner checks
       on every bank access, the load allowance on every load, the proven
       bound of every load, restore, save and engine-less commit
       (``HB_CTX_*_BOUND``), load abort requests only during a new
       window's load and answered within 30 cycles, no start after the
       stream is disabled, the 36 words or a drop after a hand-over, start
       only after a complete load (3 more words and 8 code rows for a soft
       window), code ring reads for soft streams only, code rows only
       during a soft load and beside a save only as code rows
   * - ``hb_ctx_codes_chk``
     - ``hb_ctx_codes``
     - code reads held until taken and only for soft windows, no answer
       without a read, no overflow of the two-row buffer, a restore's reads
       in flight within its room, every code row of a new window written as
       it returns, all 8 rows before the load ends
   * - ``hb_cmt_chk``
     - ``hb_cmt``
     - output port, engine reads only while done, commits of one stream and
       epoch in window order, frame length of the class, one commit per
       cycle, hand-over within 64 cycles while a slot is free, 36 words
       after each context commit, the late flag from ``stream_late`` in the
       commit cycle, one ``MISSES`` count and one ``DEADLINE`` entry for
       every truncated or late window, and every context frame read in 37
       reads back to back and never from the slot that the lane writes
       (``a_ctx_read_unbroken``, ``a_ctx_read_other_slot``)
   * - ``hb_csr_chk``
     - ``hb_csr``
     - AXI4-Lite rules inside the slave, readiness, error queues and log
       overflow, interrupt level
   * - ``hb_top_chk``
     - ``hb_top``
     - one window of a stream in the engines, dispatch only to idle engines,
       ring reads of the current epoch, readiness delay, no frame committed
       for a halted stream
   * - ``hb_eng_chk``
     - ``hb_eng``
     - use of the access port, the wide context port and the schedule cache,
       a stopped context left alone, every edge word written before it is
       read, iteration spacing inside a leg, code rows and the soft table
       held while running and all written before a soft window starts or
       resumes, code rows reading as zero
   * - ``hb_emem_chk``
     - ``hb_emem``
     - phase order and timing, schedule fields, bank port and schedule cache
       use
   * - ``hb_cnu_chk``
     - ``hb_cnu``
     - message encodings, latency, integrity error
   * - ``hb_vnu_chk``
     - ``hb_vnu``
     - alignment with the edge memory, pass control, marginal copies,
       output encodings
   * - ``hb_relay_chk``
     - ``hb_relay``
     - phase order, scans, decision region roles, counters, every initial
       pass ended within ``HB_LEG_COST`` cycles of the start or resume pulse
       or of the end of the phase before it (``a_leg_within_cost``)
   * - ``hb_load_chk``
     - ``hb_ctx``
     - The load allowance of 200 cycles from every dispatch handshake, or
       from the release when the engine was still stopped, to the engine's
       start or resume pulse, and one load per engine at a time. For a
       soft window also its load or restore bound
       (``HB_CTX_SOFT_LOAD_BOUND``, ``HB_CTX_SOFT_RESTORE_BOUND``), its 8
       code rows exactly once and the last of them within
       ``HB_CTX_SOFT_CODE_BOUND`` or ``HB_CTX_SOFT_RESTORE_CODE_BOUND``
       cycles of the dispatch.
       It prints the cycle count of every load, restore and save and keeps
       them for the overlap records.

The load checker sits in ``dv/tb``, because it shares the trace package of
the top-level testbench. A load that the context manager aborts
(``ctx_load_abort``) ends without a pulse and is not measured. A save is
counted from the cycle the engine reports stopped to its release. At the end
of every top-level test the testbench prints the cycle counts of all loads,
restores and saves of the pass.

Scheduler trace
~~~~~~~~~~~~~~~

The monitor ``hb_sched_trace`` is bound into ``hb_sched``. In a sharing
case it writes every scheduler input (configuration, windows with their lag,
engine states and ticks, saves, commits, drops) and every decision (dispatch
offers and transfers, stop, truncation and abort requests, commits without
an engine, top-ups) with its cycle. In every cycle with a top-up, a dispatch
transfer or a new stop request it also writes every stream's deficit and
balance as they stand at the end of that cycle (``DEFICITS`` and
``BALANCES``).

After the run the model replays the inputs through the scheduler rules and
compares each decision: the stream, engine and resume flag of a dispatch,
the engine of a stop request, the cycle of a truncation against the
window's deadline, and each top-up against the rule that calls for it. The
specification fixes the order of the decisions but not their latency, so we
accept a decision that the rules made in any of the 8 cycles before it, and
we fail one that is still missing 8 cycles after the rules call for it.
Several stop requests may be outstanding, but two new ones in the same cycle
fail. The replay applies the traced top-ups and the traced iterations to its
own deficits and balances, cycle by cycle as the specification defines them,
and compares them exactly with every ``DEFICITS`` and ``BALANCES`` line. A
difference is reported with the streams that differ, and the replay then
carries on from the scheduler's values, so one cause is reported once. The
replay also adds up the engine cycles in which an engine was idle while a
window could have been dispatched, in all and past the 8-cycle decision
latency.

The frames of a stream whose outcome depends on timing (a window cut at its
deadline or preempted) are compared in the testbench by window sequence and
length only. After the run the model decodes each of those windows again,
stopped after the iteration count in the header when the truncated flag is
set, and compares the whole frame. The counters are read back and compared
with the trace, the received frames and the replayed deadlines. A window
counts in ``MISSES`` when its frame is truncated or late, and the late flag
of every frame must agree with its commit against its deadline in the trace.
The deadline guard tests also give ``CHECK_DEADLINES``, so the testbench
checks the late flag of their timing-dependent frames against the deadline
and the commit cycle it traces itself.

A deadline guard test names the window it watches and what must have
happened to it (``guard_check``). From the trace the check confirms the
situation the test is about (where the truncation request fell in the
iteration, a save and a commit from the context with no resume, a stop
request that turned into a truncation, loads or a restore beside a commit
without an engine, a load abort with no start) and then its point: the
window is committed by its deadline, its frame carries the truncated flag
the situation calls for and no late flag, and frames of one stream leave in
window order. Where the carry matters, the check also decodes the next
window after a fold and after a cut on an engine and fails if the two frames
are the same, since the frame comparison could then not tell the carries
apart. The generator plays the same rounds through the scheduler's timing
model and prints its timeline of the watched streams with the same checks,
so the situation can be compared before a run.

The check gives one verdict per item, named after the test with a suffix.
Which verdicts a test gets is fixed by the keys of its case file:

.. list-table::
   :header-rows: 1

   * - Verdict
     - Asked for by
   * - ``_sched``, ``_frames``, ``_counters``
     - every sharing case
   * - ``_edf_edge``
     - ``edf_edge``
   * - ``_share``, ``_whole``, ``_order``, ``_idle``
     - ``fairness``
   * - ``_weight``
     - ``weight_change``
   * - ``_boundary``
     - ``weight_change`` with ``while_running``
   * - ``_stop``
     - ``stop_check``
   * - ``_guard``
     - ``guard_check``
   * - ``_offer``
     - ``offer_check``
   * - ``_resume``
     - ``resume_first``
   * - ``_rings``
     - ``ring_max``
   * - ``_overload``
     - ``overload``

The checker prints ``END <test>: <count> verdicts`` as its last line and
exits with 1 when a verdict failed and 0 otherwise. The runner fails the test
under ``<test>_share_check`` when the checker crashes, times out or is never
started (no trace, or a simulation that timed out), stops before its end
line, or exits with a code that does not match its verdicts. The same
failure is given when a verdict that the case asks for is missing or given
twice, or when a line starting with ``PASS`` or ``FAIL`` is not a verdict of
the case. The verdicts that did run are still reported. For example, a checker
that fails ``top_fairness_share`` and then crashes shows the share miss as
known and fails the run under ``top_fairness_share_check`` with the
verdicts it left out. No verdict takes that name, and the runner does not
excuse it even when it is listed as a known issue, because a check that did
not run cannot stand for a known miss.

Gate-level tests
~~~~~~~~~~~~~~~~

``make gls`` runs a layout netlist of ``hb_cnu`` and of ``hb_ing_ram`` (the
syndrome ingest with its ring SRAM) in Icarus with the PDK's cell models,
beside the block's RTL, and compares every output port in every cycle. Both
start with every input at X and go through reset. ``hb_cnu_gls_tb`` drives
seeded random check-node inputs for 2,000 cycles. ``hb_ing_gls_tb`` drives
mostly well-formed syndrome packets with gaps and deliberate faults (bad
length, bad TDEST, sequence gaps, stale numbers, disabled streams), enables,
disables and halts streams, and loads and releases every window it is
offered, with the SRAM macro's model below both sides. It compares a data
port of the ingest's error output only while its valid is high, and it
fails unless the run reaches a minimum of cycles, windows, syndrome
responses and error events and every error kind it injects. The seeds and
minimums are in ``dv/tests/cases/gls_cnu.args`` and ``gls_ing.args``.

Running the tests
~~~~~~~~~~~~~~~~~

``make test`` runs the model self-tests, writes every scenario's vectors,
runs both testbenches on fixed seeds in parallel and prints one verdict per
test. An engine scenario file gives one verdict per case it holds, under the
case name. A test listed in the known-issues file is reported as known and
not counted as a failure, except a sharing check that did not run to its end
(see Scheduler trace). ``make lint`` and ``make elab`` are not tests in
this sense and are not listed here.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 22 50 18 10

   * - Test
     - What it shows
     - Specification
     - Status
   * - ``model_unittest``
     - The model agrees with exact prior conversion and the threshold
       method, with hand-worked check-node and variable-node cases, and with
       a literal one-node-at-a-time decoder on whole windows. Code, schedule
       and commit-check rules, the gamma hash, ingest and the vector records
       are checked too, and so are the accuracy scoring (a logical operator
       as residual fails, a stabilizer does not) and the orders of the
       overlapping host scenario. For soft windows the lookup of each
       measurement variable's prior, the padding and pinned priors it
       leaves alone, the erasure after the lookup, the decision weight, the
       SOFT words and code rows, the readout's flip probability, bins and
       table against sampled readouts, and the float model's exact priors
       are checked. The verdicts that the case keys ask of the sharing
       check are compared with the ones the checker can give.
     - M: Number formats, Flooding iteration
     - runs in ``make test``
   * - ``eng_zero``
     - All-zero windows end at iteration 0 with a zero correction, also with
       every round erased and with a cap of 1.
     - M: Legs, scans and stopping
     - runs in ``make test``
   * - ``eng_288_basic``
     - Single windows of the 288-qubit code in both bases, S from 1 to 3,
       two erased rounds, and memory snapshots after iterations 0 to 2.
     - M: Flooding iteration
     - runs in ``make test``
   * - ``eng_144_basic``
     - The 144-qubit code with S of 4, window sequence 65,535, seed
       0xFFFFFFFF and erasures in the Z basis.
     - M: Variable-node update
     - runs in ``make test``
   * - ``eng_small_basic``
     - The 72-qubit code on the full-size engine: padding variables and
       checks, unused ports, cap 30 with S of 4.
     - M: Window graph and engine numbering
     - runs in ``make test``
   * - ``eng_deg2_basic``
     - The 12x12 toric code: degree-2 qubits and weight-4 checks, so unused
       ports land on empty slots of real checks (review entries 10 and 17).
     - M: Variable numbering
     - runs in ``make test``
   * - ``eng_negative_gamma``
     - Negative memory strengths across leg changes, with snapshots after a
       later leg's first iteration (review entry 8).
     - M: Variable-node update
     - runs in ``make test``
   * - ``eng_cap_solution``
     - A solution exactly at the cap, a solution kept against later scans,
       and a solution on the last iteration of a leg (review entry 1).
     - M: Legs, scans and stopping
     - runs in ``make test``
   * - ``eng_288_rates``
     - The 288-qubit code at 0.1, 0.5, 1 and 2% data and measurement error,
       three windows each, both bases, S from 1 to 4, legs of 8, 16 and 64.
       One window at 2% runs to the cap unconverged.
     - M: Legs, scans and stopping
     - runs in ``make test``
   * - ``eng_144_rates``
     - The same rates on the 144-qubit code, with window sequences across
       the wrap at 65,535. One window at 0.1% ends with the all-zero exit.
     - M: Legs, scans and stopping
     - runs in ``make test``
   * - ``eng_erasure``
     - Erasure flags on two rounds (3 and 4, then 0 and 7). The model checks
       that the flags change these decodes. With pinned measurement priors
       the flags change nothing, because an infinite prior is never
       replaced.
     - M: Variable-node update
     - runs in ``make test``
   * - ``eng_pinned``
     - Real variables pinned at minus infinity (data probability 1) and
       measurement variables pinned at plus infinity: signs of infinite
       inputs, pinned outputs, marginals of -128 and 127, weight 64.
     - M: Variable-node update
     - runs in ``make test``
   * - ``eng_budget_cap200``
     - A never-converging 288-qubit window at cap 200 ends after 200
       iterations and 25 legs of 8, unconverged, within 15,539 cycles from
       start to done (200 x 72 + 25 x 43 + 64). With legs of 64 it takes 4
       legs and at most 14,636 cycles (review entry 3).
     - M: Window budget
     - runs in ``make test``
   * - ``eng_soft_288_readout``, ``eng_soft_hard_after_soft``
     - A soft window of the 288-qubit code with codes from the readout model
       at a separation of 4 sigma and the host table of that readout. The
       SOFT0 to SOFT2 words and the eight code rows are loaded, every code 0
       to 15 gives some measurement variable its prior, the same window
       decoded as a hard window differs, and the V2C banks and marginals
       after iterations 0 and 1 show the looked-up priors. The same rounds
       then run as a hard window, which must ignore the codes left in the
       code memory.
     - M: Variable-node update, Engine access port, Wide context port
     - runs in ``make test``
   * - ``eng_soft_144_sweep``, ``eng_soft_small_padding``
     - Codes on padding checks. The 144-qubit and 72-qubit codes on the
       full-size engine with codes on checks m to 143 (a sweep of
       (c + 5t) mod 16, and random codes), which must leave the pinned
       padding variables alone. The model checks that padding codes of 0 and
       15 decode the same. The sweep's table has the zero tag (p = 0.5) at
       code 0 and plus infinity (p = 0) at code 15.
     - M: Variable-node update
     - runs in ``make test``
   * - ``eng_soft_erased_rounds``, ``eng_soft_infinite_entries_erased``
     - Erased rounds 2 and 5 of a soft window, which give their measurement
       variables the zero tag whatever their codes. With table entries of
       plus and minus infinity looked up in erased rounds 1 and 4, those
       variables stay pinned, because the erasure applies to the prior after
       the lookup and never replaces an infinite one.
     - M: Variable-node update
     - runs in ``make test``
   * - ``eng_soft_cap200``
     - A never-converging soft window at cap 200 (readout separation of 2
       sigma, 5% data error) ends after 200 iterations and 25 legs of 8
       within 15,539 cycles from start to done.
     - M: Window budget
     - runs in ``make test``
   * - ``eng_soft_save_restore``, ``eng_soft_save_restore_reset``
     - A soft window stopped at a leg boundary (without a kept solution, and
       with a solution on the last iteration of the stopped leg). The next
       window's code rows are written while the engine is stopped, that
       window runs, and the restore writes the stopped window's code rows
       again (after a reset in the second case). The resumed run gives the
       uninterrupted result, committed words and snapshots.
     - M: Wide context port, Engine access port
     - runs in ``make test``
   * - ``engine_iteration_time``
     - The longest interval between iterations over all engine cases is at
       most 72 cycles.
     - M: Flooding iteration
     - runs in ``make test``
   * - ``top_one_stream_288``, ``top_one_stream_144``,
       ``top_one_stream_small``
     - One stream of each code end to end: events, windows, carry, frames,
       counters and the interrupt status. The 288-qubit stream starts at
       sequence 65,530 and wraps.
     - I: Syndrome input, Correction output
     - runs in ``make test``
   * - ``top_code_128``
     - Two streams, X and Z basis, of a 128-qubit toric code (16 by 4, m of
       64). A syndrome packet then has one full data beat, and each round of
       a frame ends its data and its measurement section on a full word, so
       the last word of each section must not be masked. It kills mutant
       m33.
     - I: Syndrome input, Correction output
     - runs in ``make test``
   * - ``top_four_engines``
     - Eight streams of three codes in four classes share the four engines,
       with S up to 4 and caps of 64 and 120.
     - M: Scheduler
     - runs in ``make test``
   * - ``top_dropped_round``
     - Dropped rounds give gaps of 1 and 2, ``GAP`` entries and the erasure
       flags of the frame header.
     - I: Input processing
     - runs in ``make test``
   * - ``top_padding_bits``
     - The 144-qubit stream of ``top_one_stream_144`` with every packet bit
       at or above m set. Ingest ignores them, so the frames are unchanged.
     - I: Syndrome input
     - runs in ``make test``
   * - ``top_gaps``
     - Gaps of 1, 2, 3 and 4 rounds, one of them across the sequence wrap,
       each logged with its size and decoded with erased rounds.
     - I: Input processing
     - runs in ``make test``
   * - ``top_packet_errors``
     - Every row of the input processing table as raw packets: bad TDEST,
       short and long packets, a disabled stream, a long gap and a duplicate
       number that halt their streams, a halted stream, a full ring and a
       gap, with the ``DROPPED`` count and ``SSTATUS`` (review entry 5).
     - I: Input processing
     - runs in ``make test``
   * - ``top_soft_packets``
     - Soft round packets on two soft streams (full size, and m = 36 with
       every bit and code above m set), with a gap, a stray TDEST and a long
       packet, hard packets on the soft streams and soft packets on two hard
       streams, each refused as ``BAD_LENGTH`` with the beats received, the
       error log, ``DROPPED``, ``INPUT_MODE`` and the windows of every
       stream. The soft windows decode with the class priors, so the frames
       do not check the codes.
     - I: Syndrome input, Input processing
     - runs in ``make test``
   * - ``top_class_rewrite``
     - New priors committed while another stream's window holds the old
       copy. Each window decodes with the copy it was dispatched with.
     - M: Code tables
     - runs in ``make test``
   * - ``top_copy_busy``
     - A write into a shadow copy that a running window references is
       refused with ``COPY_BUSY``, and the same write is taken once the
       window is committed.
     - I: Per-class registers
     - runs in ``make test``
   * - ``top_copy_busy_schedule``
     - As ``top_copy_busy``, with a schedule word written into the
       referenced copy as well, which is refused with ``COPY_BUSY`` too.
     - I: Per-class registers
     - runs in ``make test``
   * - ``top_host_limits``
     - Register reads and writes at the limits of the host interface. A
       second ``CLASS_COMMIT`` during a commit is refused without a log
       entry, while a class register read and a ``CLASS`` write made during
       the commit are held and then answered. A commit of class 4 and leg
       lengths of 7 and 65 are refused with ``BAD_VALUE``, and write-only
       registers read 0. Refused writes then fill the error log to 16
       entries, two more are dropped with the overflow flag and
       ``IRQ_STATUS.LOG_OVERFLOW``, and clearing that cause clears the flag.
       A 300-beat packet for a disabled stream is dropped as ``BAD_LENGTH``
       with a detail of 255.
     - I: Registers, Errors, Input processing
     - runs in ``make test``
   * - ``top_refused_graph``
     - Commit results 1 to 5, class switches to another graph or an invalid
       class, an enable before any commit, out-of-range stream values, an
       invalid prior, and unmapped or read-only accesses (review entry 7).
     - I: Committing a class, Errors
     - runs in ``make test``
   * - ``top_registers``
     - The reset value of every register, read-back of every read-write
       register at both ends of its range and of a whole shadow copy,
       refused writes to read-only registers, and the epoch over two enables.
     - I: Registers
     - runs in ``make test``
   * - ``top_soft_registers``
     - ``INPUT_MODE`` and ``SOFT_PRIOR``: reset values, mode writes taken
       while every stream is disabled, bits above 15 refused with
       ``BAD_VALUE``, a mode write that flips an enabled stream's bit
       refused with ``MODE_REFUSED`` and no bit changed, one that flips only
       disabled streams' bits taken. Both copies' soft tables read back
       across two commits, NaN, negative and above-one values refused with
       ``PRIOR_INVALID``, and writes into a shadow copy that a running window
       references refused with ``COPY_BUSY`` until the window is committed.
     - I: Global registers, Per-class registers, Errors
     - runs in ``make test``
   * - ``top_axil_overlap``
     - 48 groups of overlapping writes and reads on independent channels,
       with the write data before, with and after its address. Refused
       values, partial strobes, read-only writes, unmapped reads and
       error-log pops are mixed into the groups. Every response and read
       value is checked, popped entries join the final error-log
       comparison, and the test fails if any of nine kinds of meeting
       requests never happened (a second AW, W or AR offered while one is
       open, a read taken while a write is open, data before, with and
       after its address, B and R held).
     - I: Registers, Requests that meet
     - runs in ``make test``
   * - ``top_random_mix_a``, ``top_random_mix_b``
     - All sixteen streams on four classes, on two fixed seeds. Each stream
       has its own round period (about 1,700 to 5,100 cycles) and jitter
       of up to 10%, a cap of 40 to 200 and S from 1 to 4. Six streams
       drop one run of 1, 1, 2, 2, 3 and 4 rounds. The consumer is ready in
       55% of cycles, with long stalls. Every frame is compared with the
       model and every converged one over GF(2), all four engines must run
       a window, and no window may be counted as a miss.
     - I: Input processing, Correction output; M: Scheduler
     - runs in ``make test``
   * - ``accuracy_ci``
     - The accuracy run below cut to 100 windows, with every window checked
       bit-exact on the engine testbench.
     - M: Legs, scans and stopping
     - runs in ``make test``
   * - ``accuracy_soft_ci``
     - The soft accuracy run below cut to 100 windows, with every soft window
       checked bit-exact on the engine testbench, without the hard-input
       decodes. It took 66 s on the coverage build.
     - M: Variable-node update
     - runs in ``make test``
   * - ``top_stale_schedule``
     - Engine 0 holds copy A of class 0 after a window. With the stream
       disabled, copy B and then copy A are written with other graphs and
       committed. Every window after the re-enable must be decoded on the
       new graph of copy A (review entry 14).
     - M: Code tables, Dispatch and load
     - runs in ``make test``
   * - ``top_one_stream_288_reset``, ``top_four_engines_reset``
     - ``rst_n`` asserted in mid-traffic: outputs low during reset, a
       transfer on every port from the first cycle after it, then the whole
       scenario again.
     - I: Reset
     - runs in ``make test``
   * - ``top_*_gf2``
     - Every converged frame that the top-level testbench received
       reproduces its window's events over GF(2).
     - I: Correction output
     - runs in ``make test``
   * - ``top_iteration_time``
     - The iteration budget of 72 cycles also holds with four engines and
       shared units busy.
     - M: Flooding iteration
     - runs in ``make test``
   * - ``eng_save_leg_end_solution``, ``eng_save_unconverged_leg``
     - A stop request in the middle of a leg stops the engine at the end of
       that leg. The result at the stop, the marginal rows and the rows of
       the committable kept decision read through the wide context port
       match the model, and the relay state words are read through the
       access port. They are written back after another window has run on
       the engine (and, for the second case, after a reset), and the resumed
       run gives the result, committed words and snapshots of the
       uninterrupted run. The first case finds a solution exactly on the
       last iteration of the stopped leg (review entry 1), and the second
       keeps no solution at the stop.
     - M: Engine access port, Legs, scans and stopping
     - runs in ``make test``
   * - ``eng_save_stop_lapses``
     - A stop requested in the leg where the window ends: the engine reports
       done with the uninterrupted result and never stops.
     - I: Requests that meet
     - runs in ``make test``
   * - ``eng_trunc_at_tick``, ``eng_trunc_variable_phase``,
       ``eng_trunc_later_initial_pass``, ``eng_trunc_kept_solution``
     - A truncation request ends the window at the next iteration boundary
       with the truncated bit and the best decision so far, kept solution or
       best unconverged decision, as the model truncated at the reported
       count. A request in a later leg's initial pass may also end the window
       right after that pass, which then counts as a leg.
     - M: Truncation
     - runs in ``make test``
   * - ``eng_abort_running``, ``eng_after_abort``
     - An abort takes the engine out of RUNNING within one iteration and a
       scan, and the next window on the same engine is bit-exact.
     - I: Streams
     - runs in ``make test``
   * - ``top_preempt_resume``
     - Three over-share streams with long windows are preempted by two
       weight-8 streams, one with a long window that keeps the stopped
       engine busy and one with short windows. Every frame equals the
       uninterrupted decode, at least two saves happen and at least one
       window resumes on another engine than the one it stopped on. Once a
       window is preempted, the host commits a new copy of its class (other
       priors and gamma table) and writes seed, S and cap of the three
       streams, which must change no frame (review entry 9). ``PREEMPTIONS``
       equals the saves seen at the scheduler's ports.
     - M: Preemption, Context memory
     - runs in ``make test``
   * - ``top_context_tag``
     - White-box: the testbench flips bit 0 of the owner-record epoch of a
       preempted stream inside the context manager. The restore must log
       ``TAG_MISMATCH`` with the window sequence, raise the interrupt, halt
       the stream and give no frame for the window, while the other streams
       stay bit-exact. The context checker's owner-record invariant is
       broken on purpose, so every assertion is off from the flip until the
       record is cleared, because the simulator cannot switch off one
       assertion alone.
     - M: Context memory, I: Errors
     - runs in ``make test``
   * - ``top_truncate_running``
     - A window still running at its truncation point ends at the next
       iteration boundary. Its frame carries the truncated flag, and not the
       late one since it is committed by its deadline, an iteration count
       that the deadline allows and the legs and decision the model gives
       for that count, and the next window is bit-exact with the carry it
       leaves. ``MISSES``, ``UNCONVERGED``, ``DEADLINE`` in the
       log and in ``IRQ_STATUS`` are checked.
     - M: Truncation
     - runs in ``make test``
   * - ``top_truncate_preempted``
     - A weight-1 window with a cap of 32 and a deadline 4,400 cycles after
       it is ready is preempted for a weight-8 window, stays saved until its
       truncation point and is committed from its context by its deadline,
       with the result it had at the stop (16 or 24 iterations) and the
       truncated flag but not the late one. It still counts in ``MISSES``
       and logs ``DEADLINE``. The next window is bit-exact with its carry.
       The other three engines run weight-8 windows to a cap of 160 with a
       period of 3,200 cycles, so each of them would miss its deadline if it
       were stopped, and the stop rules take the target first. The 4,400
       cycles keep the target clear of that threshold at the stop (with
       4,000 it falls among the windows that would miss, and stream 0 is
       stopped instead).
     - M: Truncation
     - runs in ``make test``
   * - ``top_truncate_waiting``
     - Four long windows hold every engine while a window with a 64-cycle
       deadline waits, too short for any stop to free an engine for it. It
       is committed without an engine with a zero correction, 0 iterations,
       legs and solutions, and the unconverged and truncated flags but not
       the late one. Its rounds 0 to 3 events are folded into the carry, so
       the next window's frame is bit-exact (review entry 15).
     - M: Truncation
     - runs in ``make test``
   * - ``top_epoch_preempted``
     - A stream is disabled and enabled again while its window is preempted.
       The old window gives no frame, ``SSTATUS`` shows it retired at once,
       and the new sequence decodes from a zero carry, so the old window
       wrote no carry for the new epoch (review entry 6).
     - M: Isolation, Context memory
     - runs in ``make test``
   * - ``top_four_finish``
     - Four streams of pinned windows, with caps staggered against the load
       order, while the consumer holds back. The first windows are made
       ready apart by the differences of their running times, so each loads
       alone and the four engines reach DONE together. Every frame is
       bit-exact, each is committed at most 64 cycles after its engine
       reports done, and the test fails unless four engines reach DONE
       within 4 cycles of each other, so that all four lanes ask for their
       commit cycles together. The four engines reach DONE in one cycle,
       and the last of them is committed 46 cycles later.
     - I: Correction output
     - runs in ``make test``
   * - ``top_deadline_edges``
     - The consumer holds its frames while one stream and then a gap stream
       run one window at a time on engine 0, so engine 0's four frame slots
       and the output path behind them fill (six frames in this run) and
       every later window waits in DONE. The host then lets out one frame
       for each window, either at once or aimed at the window's traced
       deadline plus an offset, with the cycles from a release to its commit
       as measured at the release before (98 in this run). Five windows are
       aimed 2 and 1 cycles before, at, and 1 and 2 cycles after their
       deadlines.
       Every late flag is compared with the traced deadline, every late
       window must log ``DEADLINE``, and the test fails unless commits at
       each of the five offsets were seen. Packets with a gap of four make
       two windows ready at once, with one deadline for both. In three pairs
       the first window is let out at once, and the second, dispatched after
       it, is aimed at its deadline. In the last pair the first window is
       held until a cycle after the shared deadline, so its second becomes
       the head past its deadline and is committed as never dispatched. The
       first pair carries one data error, so its first window runs an
       iteration. After the consumer goes on, three streams run 40
       iterations each beside a weight-8 stream that keeps its credit, so
       they end in the same debt, and blockers then hold the engines. Two
       windows of other streams are made ready two cycles before an engine
       goes idle, the first as a blocker's engine frees and the second as
       the engine that took the first one frees. Each has an earlier
       deadline than an older window of its class that waits then (one of
       the three streams' next windows), and the dispatches must follow the
       replayed rules. The test fails unless at least one such dispatch is
       seen. The ready times of this part were placed from the idle times
       of an earlier run.
     - M: Scheduler, Truncation
     - runs in ``make test``
   * - ``top_late``
     - ``PERIOD`` is 16, so every deadline passes 64 cycles after the window
       is ready, before any window can finish. Every frame must carry the
       late and truncated flags and equal the model decode cut at the
       iteration count it reports. ``WINDOWS``, ``MISSES`` and the
       ``DEADLINE`` entries equal the window count, and ``ITERATIONS`` and
       ``UNCONVERGED`` match the trace and the frames.
     - M: Truncation
     - runs in ``make test``
   * - ``top_disable_commit_end``
     - Two streams are disabled next to the commit cycle of a finished
       window, one just before it and one just after. The first window must
       leave no frame although its engine finished less than 64 cycles
       before the disable, and the second window's frame must have been
       committed before the commit unit saw the stream disabled.
     - I: Requests that meet, Streams
     - runs in ``make test``
   * - ``top_latest_start``
     - One weight-8 stream (cap 64) against fifteen weight-1 streams (cap 8),
       legs of 64, windows that run to their caps, all ready at once. Every
       window needs at most one leg of 8 for each unit of its stream's
       weight (min(cap, 8 w), which is the cap here) and has its latest
       start at or after its ready time. The scenario reads this as within
       the share, since a stream holds no credit at its ready time and a
       top-up credits only 2 w. Every window must finish by its deadline:
       late flag compared, ``MISSES`` 0, frames bit-exact, dispatch order
       as the rules decide (review entries 2 and 16). No window becomes
       urgent here, because the fifteen short windows clear the engines
       well before the weight-8 window's latest start, so urgent dispatch
       and its preemptions are checked in ``top_fairness`` and
       ``top_weights``.
     - M: Latest start, Dispatch
     - runs in ``make test``
   * - ``top_offer_train``, ``top_offer_train_folded``,
       ``top_offer_in_share``
     - Sixteen streams of the 72-qubit code (a hard round is the header and
       one syndrome beat), one at weight 8 and fifteen at weight 1, with a
       ``PERIOD`` of 4,000. While every engine is idle, the rounds that
       complete a window of each stream come back to back, so windows are
       announced two cycles apart until the loads of the first dispatches
       hold back the input, and the sixteen announcements take about 100
       cycles. In
       ``top_offer_train`` these are the first windows, after seven rounds
       of each stream. In ``top_offer_train_folded`` the first windows are
       due at once (``PERIOD`` of 1) and all sixteen are committed without
       an engine, ``PERIOD`` is written back, and the train is of the
       second windows. ``top_offer_in_share`` sends the rounds of all
       streams back to back every period, so three bursts of windows within
       their share are announced. The first dispatch offer of every train
       must come within the decision latency of 8 cycles of the cycle in
       which its first window can be dispatched, every window of a train
       must be given an engine, no engine may stay idle beside a
       dispatchable window past the latency anywhere in the run, and every
       dispatch must follow the replayed rules (review entry 47).
     - M: Dispatch
     - runs in ``make test``
   * - ``top_offer_train_descending``
     - The train of ``top_offer_train`` with period registers of 4,000 less
       the stream number, so every window announced is due before all the
       windows announced ahead of it. The checks are the same. Each arrival
       outranks the pick, so it is the lone arrival offered in the pick's
       place (review entry 47).
     - M: Dispatch
     - runs in ``make test``
   * - ``top_weights``
     - Eight saturated streams of weight 1. The weight of stream 2 is written
       to 8 just after its third window is ready, while the others run. The
       replay uses the weight sampled at each dispatch and commit, so a
       weight applied earlier shows as a different dispatch or stop.
       ``ITERATIONS`` must match the iteration ticks of the trace.
     - M: Deficit, I: Requests that meet
     - runs in ``make test``
   * - ``top_weight_running``
     - Eight saturated streams of weight 1. The weight of stream 2 is written
       to 8 while its third window runs. From the first commit or dispatch
       of the stream after the write, every top-up must credit the stream's
       balance with 16 (the quantum at weight 8) besides the iterations it
       ran, and the replay checks every decision and every deficit against
       the rules.
     - M: Deficit
     - runs in ``make test``
   * - ``top_weight_boundary``
     - Three never-converging streams run while stream 9 decodes a window at
       a cap of 60 on the fourth engine. Its weight is written from 1 to 8
       300 cycles after that window starts, and its next window comes only
       after a pause of 8,000 cycles. No dispatch of the stream falls between
       the write and the commit, so the commit is the first sample, and
       every top-up between the commit and the next dispatch must credit
       16.
     - M: Deficit
     - runs in ``make test``
   * - ``top_fairness``
     - Sixteen streams of never-converging windows at weights 1, 2, 4 and 8
       (four streams each), cap 200, legs of 8, rounds every 4,000 cycles.
       Each stream's share of the iterations in three 80,000-cycle intervals
       must be within 3% of its own weighted share. Engine idle time and
       context bank load are printed (review entries 4, 11 and 18).
     - M: Verification reading of the targets
     - runs in ``make test``, ``top_fairness_share`` and
       ``top_fairness_whole`` fail (known issues)
   * - ``top_overload``
     - Stream 0 fed never-converging windows at cap 200, streams 1 to 15 at
       0.5% error with S of 4, six windows each at the minimum round period.
       No window of streams 1 to 15 is late, the ring of stream 0 never holds
       more than 12 rounds, no ``RING_FULL`` or ``SYNC_LOST`` is logged, and
       ``MISSES``, ``UNCONVERGED`` and the ``DEADLINE`` and ``UNCONV`` causes
       match the model (review entry 5).
     - M: Truncation, I: Correction output
     - runs in ``make test``
   * - ``top_stop_leg_start``
     - Four never-converging weight-1 streams hold the engines with legs of
       8 that start within a few cycles of each other. A waiting window only
       becomes eligible at a top-up, and here the top-ups fall at the end of
       one victim's leg and two iterations later, so the weight-8 stream gets
       a window with a deadline 4 cycles after its ready time. That window is
       committed as never dispatched while the stream keeps the credit of
       the next top-up, and the window behind it, which needs the cap of
       200, becomes the head just after the victims' legs start. The first
       stop after it is ready must go to a never-converging stream that had
       done at most one iteration of its leg, and the window must be
       committed by its deadline (review entries 25 and 34).
     - M: Preemption, Isolation
     - runs in ``make test``
   * - ``top_stop_lands_first``
     - A never-converging stream and three windows that need the cap hold the
       engines. A new window becomes ready just before the top-up at which
       the three are six iterations into their legs and the never-converging
       one two. The stop must go to the never-converging stream although a
       stop of one of the three would land first, since their streams'
       balances cover them, and all four windows checked frame by frame
       must be on time (review entry 28).
     - M: Preemption, Isolation
     - runs in ``make test``
   * - ``top_stop_covered``
     - Three never-converging streams hold three engines with windows at the
       cap of 200, which would miss their deadlines if they were stopped. A
       fourth stream, idle until then so that its balance has grown past
       100, runs a never-converging window at a cap of 100, and its period
       register puts that window just clear of the same threshold. A
       weight-8 window then waits. The stop must go to one of the three and
       never to the covered window, which must be committed by its deadline,
       bit-exact. From the trace the check confirms the premises at the
       stop: the covered window's deficit made it a candidate, its balance
       covered the iterations it had left, it was clear of the threshold by
       less than one leg (600 cycles), and the other three were past it, so only the
       balance rule kept the stop off the covered window. With the period
       register at 2,390 the covered window is 564 cycles clear of the
       threshold at the stop and the other three are 517 to 541 cycles past
       it.
     - M: Preemption
     - runs in ``make test``
   * - ``top_stop_covered_urgent``
     - A never-converging stream runs 200 iterations alone while four idle
       streams build balances of about 200. These four then hold the
       engines with never-converging windows at a cap of 100, so each
       stream's balance covers the rest of its window. A weight-8 window
       whose period register is 500 takes its quantum at once when it is
       ready and is urgent three cycles later. The stop must go to the
       covered window whose stop lands first (then the smallest B / w, then
       the lowest engine), the urgent window must be committed by its
       deadline, and every frame is bit-exact. From the trace the check
       confirms that the waiting window was urgent at the stop and was
       dispatched as urgent, that every engine ran a covered window and
       that at least two of them were candidates. The trace gives deficits
       only with a top-up, a dispatch or a stop request, so the check adds
       the quantum at once when it fell after the last record before the
       lagged cycle. The stop went to the window with 2 iterations left in
       its leg (the others had 4, 6 and 8), and the urgent window was
       committed 1,673 cycles before its deadline.
     - M: Preemption
     - runs in ``make test``
   * - ``top_trunc_loading``
     - Four never-converging streams hold the engines. A weight-8 window
       whose deadline is 23 cycles inside its dispatch limit when the stop
       lands stops one of them and is loaded beside the victim's save, which
       runs alone. In the 53 cycles after the dispatch, seven windows of
       other streams become ready, due before it and too close to their
       deadlines for a dispatch, so its rank rises to 7 and its loading
       point (170 + 66 x 7 cycles before its deadline) lies 20 cycles before
       the last of them is ready.
       The load must be aborted (``LOAD_ABORT`` before any start), the
       window committed as never dispatched by its deadline (truncated, not
       late, 0 iterations), and each of the seven by its own deadline. The
       period register of its stream is then set back, so its next window
       decodes in full, and both frames must equal the model's frames of
       the never-dispatched path, whose fold of the events into the carry
       gives the next window a different frame than a cut on the engine.
     - M: Truncation
     - runs in ``make test``
   * - ``top_four_loads``
     - Four streams of four classes with four different graphs. The host
       writes new priors into every shadow copy, commits the four classes
       once seven rounds of each stream are in, so each commit broadcasts
       its schedule to the engines, and the rounds that complete the four
       windows follow right after, one packet after another, on idle
       engines. Every load meets the load allowance, each window starts
       within 200 cycles of its ready time, the first and the last of the
       four loads overlap in time, and every frame is bit-exact on the new
       copies.
     - M: Dispatch and load, Code tables
     - runs in ``make test``
   * - ``top_save_beside_restore``
     - Twelve saturated streams of weights 1, 2, 4 and 8 with long windows
       (cap 100), three windows a stream, so over-share windows are saved
       while others are restored. At least four saves must happen, a save must overlap the
       restore of another stream and each of the two must take at most twice
       the shortest save or restore of the test, and every frame equals the
       uninterrupted decode. The cycle counts of all saves and restores are
       printed.
     - M: Context memory
     - runs in ``make test``
   * - ``top_context_tag_handover``
     - A preempted window stays saved past its deadline, and the owner
       record of its context is flipped in the cycle after the commit unit
       takes it. No frame may leave for it, ``TAG_MISMATCH`` is logged with
       its window sequence, ``WINDOWS`` stays 0 and the stream halts, while
       the other streams stay bit-exact. The streams and the stop are those
       of ``top_truncate_preempted``.
     - M: Context memory, Commit
     - runs in ``make test``
   * - ``top_disable_in_save``, ``top_disable_in_restore``
     - The stream of a preempted window is disabled while its context is
       being saved, and in the second test while it is being restored. The
       window leaves no frame and no log entry, ``SSTATUS`` shows it retired,
       and after the enable the new sequence decodes from a zero carry.
     - I: Streams, Requests that meet; M: Context memory
     - runs in ``make test``
   * - ``top_disable_running``
     - A stream is disabled 1,500 cycles into the run of a window that would
       run to its cap of 200, with no stop or deadline near. The engine must
       leave RUNNING within one more iteration, without a done pulse or a
       stop, the window leaves no frame and no log entry, ``SSTATUS`` shows
       it retired 400 cycles later, and the new sequence after the enable
       decodes from a zero carry. The model checks that the carry the old
       window would leave changes the new frame, and the frames of two other
       streams are bit-exact.
     - I: Streams, Requests that meet
     - runs in ``make test``
   * - ``top_halt_running``
     - One stream with legs of 8 and a cap of 40 runs a window that never
       converges. 300 cycles after its ready beat a round 100 ahead of the
       expected number arrives, so ``SYNC_LOST`` is logged and the stream
       halts inside the run. The engine must leave RUNNING without a done
       pulse or a stop and complete at most one iteration after the halt,
       not counting the 8 cycles of decision latency. No frame may leave,
       ``WINDOWS`` reads 0, ``ITERATIONS`` equals the iteration ticks
       traced in the run, and ``SSTATUS`` shows the stream halted with its
       window retired (review entry 48).
     - I: Streams; M: Disable and errors, Truncation
     - runs in ``make test``
   * - ``top_halt_waiting``
     - Four windows at a cap of 200 hold the engines when a fifth stream's
       window becomes ready, and a round 100 ahead of the expected one halts
       that stream about 14 cycles later. The window must be announced
       before the halt and never dispatched. It leaves no frame, its
       ``WINDOWS`` and ``ITERATIONS`` read 0, ``SSTATUS`` shows it retired,
       and the four long windows are bit-exact (review entry 48).
     - I: Streams; M: Dispatch, Disable and errors
     - runs in ``make test``
   * - ``top_disable_load_beside_save``
     - Four long windows hold the engines when a weight-8 window becomes
       ready, so one of them is stopped and the new window is loaded beside
       its save. The new window's stream is disabled during that load, which
       the trace must show beside the save. The load must then be aborted
       without a start pulse, and no engine may run the stream before it is
       enabled again. The window leaves no frame and no log entry, the
       stopped window resumes and is bit-exact, and the new sequence decodes
       from a zero carry.
     - I: Streams; M: Dispatch and load, Truncation
     - runs in ``make test``
   * - ``top_disable_abort_at_save_end``
     - One class of the 72-qubit code with legs of 8. Streams 0 to 3
       (weight 1, cap 200, S of 4, no deadline) send eight random rounds
       back to back and take the four engines with never-converging
       windows. 300 cycles later stream 4 (weight 8, cap 40, ``PERIOD``
       2,000) sends its eight rounds and stream 5 (weight 1, cap 200) right
       after it, so streams 0 and 1 are stopped and the two new windows load
       beside their saves. Stream 5 is disabled 106 cycles after its load
       beside engine 1's save is seen, which lands two cycles before that
       save ends. The load must be aborted without a start pulse and must
       end in the first idle cycle of the engine after the save, the cycle
       in which the scheduler offers that engine to stream 0's preempted
       window (``DISABLE_IN`` with ``AT_SAVE_END``). No window may then
       still count as loading beside the resumed engine
       (``a_incoming_beside_save``), stream 5's new sequence after the
       enable must be dispatched and decode from a zero carry, and every
       other frame is bit-exact (review entry 58).
     - I: Streams; M: Dispatch and load, Truncation
     - runs in ``make test``
   * - ``top_disable_at_announce``
     - One stream sends the eight rounds of its first window. The last beat
       of the eighth round waits 24 cycles, and the host's write of 0 to
       ``ENABLE`` is aimed from the beat before it so that the stream reads
       disabled from the cycle in which the window is announced, which the
       trace must show. The window must never be dispatched, no frame may
       leave, ``WINDOWS`` reads 0, nothing is logged and ``SSTATUS`` shows
       the stream retired.
     - I: Streams; M: Scheduler
     - runs in ``make test``
   * - ``top_disable_beside_load``
     - Stream 1's window runs to its cap on one engine, and stream 0's
       window becomes ready just after it starts. Stream 1 is disabled while
       stream 0's window loads on another engine, at least two cycles before
       its start, which the trace must show. Stream 0's window starts and is
       bit-exact, and stream 1's leaves no frame and is retired. Every
       engine's ``a_start_live`` must read its own load record.
     - I: Streams; M: Disable and errors
     - runs in ``make test``
   * - ``top_disable_trunc_commit``
     - A preempted window stays saved past its deadline, and its stream is
       disabled 12 cycles after the commit from its context is taken, which
       the trace must show inside that commit. The window leaves no frame,
       ``WINDOWS``, ``UNCONVERGED`` and ``MISSES`` do not count it, and its
       ``DEADLINE`` entry is optional. The new sequence decodes from a zero
       carry, which the kept decision at either possible stop would change.
       The streams and the stop are those of ``top_truncate_preempted``.
     - I: Requests that meet; M: Engine-less commits
     - runs in ``make test``
   * - ``top_disable_fold_commit``
     - Four long windows hold the engines while a window with a 64-cycle
       deadline waits, and its stream is disabled 12 cycles after the commit
       of the never-dispatched window is taken, inside that commit. The
       window leaves no frame and the counters do not count it, its
       ``DEADLINE`` entry is optional, and the new sequence decodes from a
       zero carry, which the fold of the old window's events would change.
       The streams are those of ``top_truncate_waiting``.
     - I: Requests that meet; M: Truncation
     - runs in ``make test``
   * - ``top_restore_old_copy``
     - An over-share window of class 1 is saved, and the host then commits
       new priors into class 1. A new window of the class, ready once the
       commit is over, waits with the saved one until engines free up. The
       restore on the old copy must overlap the load on the new copy, with
       the load allowance on both, and each window decodes on its own copy.
       The status read after the commit expects the shadow-referenced bit
       set, because the saved window still holds the copy that became the
       shadow.
     - M: Code tables, Context memory
     - runs in ``make test``
   * - ``top_ctxc_beside_restore``
     - Two over-share windows are saved. One stays saved past its deadline
       and is committed from its context while the other is restored, and
       the restore meets the load allowance.
     - M: Truncation, Context memory
     - runs in ``make test``
   * - ``top_epoch_full_buffer``
     - The consumer holds every frame, so the lane of the stream's engine
       fills its output bank and a finished window waits in its engine. The
       host then disables and enables the stream and lets the consumer go.
       The frames committed before the disable leave, the held window and
       the later old ones never do, and the new epoch decodes from a zero
       carry, so no old-epoch carry, ring release or frame reached it.
     - M: Isolation, Commit
     - runs in ``make test``
   * - ``top_class_weight_switch``
     - While window 2 of one stream runs, the host writes its weight and a
       new class with the same graph and other priors, offset, gamma and
       leg length, and three other streams run throughout. Windows 0 to 2
       decode on the old class and every later one on the new class, frame
       by frame.
     - I: Per-stream registers, Streams; M: Deficit
     - runs in ``make test``
   * - ``top_leg_cost``
     - One stream alone on the 288-qubit code with never-converging windows
       run to a cap of 64. Window 0 runs one leg of 64, and a class switch
       while it runs puts window 1 on legs of 8 with the same graph and
       priors. Window 1 may take at most the time of window 0 from its ready
       time to its header plus ``HB_LEG_COST`` for each of its 7 further
       legs (``EXPECT_LEG_COST``, review entry 49). It takes 301 cycles more,
       so each later leg costs 43 cycles.
     - M: Window budget, Latest start
     - runs in ``make test``
   * - ``top_trunc_meets_end``
     - Fourteen streams with one pinned window each that runs to a cap of
       12, each with its own deadline from 880 to 1,296 cycles after ready,
       32 cycles apart, so some deadlines fall in the last iteration or the
       final scan. Those windows must give their own end with the truncated
       flag clear and the late flag of their commit cycle, earlier ones a
       cut with the flag set, and at least one window must end on its own
       after its engine took a truncation request.
     - I: Correction output
     - runs in ``make test``
   * - ``top_counter_edges``
     - Reads and clears of the per-stream counters placed across the cycle
       in which the counter increments. A pinned window runs to its cap of
       200, and in each of seven legs the host clears its stream between two
       ticks, reads ``ITERATIONS`` at the third tick after that and clears
       the stream at the fifth, from 6 cycles before the tick to the tick
       itself (offsets of the handshake from the increment traced at the
       unit port).
       A second stream has 29 pinned windows cut at their deadline, so
       ``WINDOWS``, ``MISSES`` and ``UNCONVERGED`` increment in one commit
       cycle, and reads of each counter and clears of the stream are placed
       at the same offsets from those commits. A read must give the count
       before or after the increment, and a clear must leave all the
       stream's counters with the increment or all without it. Ordered by
       the offset from the increment traced at the unit ports, the side
       must change exactly once, between two accesses one cycle apart.
       ``PREEMPTIONS`` is not placed, because its increment comes at the end
       of a save and the scenario has no stopped window.
     - I: Per-stream counters, Requests that meet
     - runs in ``make test``
   * - ``top_errors_same_cycle``
     - Twelve one-beat packets, each a length fault, start 36 cycles after
       the engine of a window cut at its deadline reports done, so ingest
       raises errors through the commit cycle that logs ``DEADLINE``. Twelve
       more run while the host writes weight 0 (``BAD_VALUE``). At least two
       cycles must have two or more error sources pushing, as traced at the
       queues in front of the log. Every entry must be in the log, compared
       as a multiset because the interface leaves the order free, and
       ``IRQ_STATUS`` must show ``ERROR``, ``DEADLINE`` and ``UNCONV`` after
       the first pair and ``ERROR`` alone after the second, with no
       overflow.
     - I: Errors, Requests that meet
     - runs in ``make test``
   * - ``top_late_backpressure``
     - The consumer takes no beat while one stream's windows fill their
       lane's output bank, so its seventh window waits in its engine for
       8,000 cycles, past its deadline. That frame must carry the late flag
       and not the truncated one. Before this, a pinned window of another
       stream is cut at its truncation point and must be committed by its
       deadline, with the truncated flag and not the late one. Both windows
       count in ``MISSES`` and log ``DEADLINE``, and every late flag is
       compared with the traced deadline and commit cycle.
     - I: Correction output; M: Truncation, Commit
     - runs in ``make test``
   * - ``top_guard_too_late``
     - A window whose deadline is 400 cycles after it is ready, closer than
       the scheduler's dispatch limit, must never be dispatched. It is
       committed without an engine by its deadline, with a zero correction,
       the unconverged and truncated flags and no iterations, and its events
       are folded into the carry of the next window, which runs without a
       deadline. ``ITERATIONS`` counts the next window only.
     - M: Deadline guard, Truncation
     - runs in ``make test``
   * - ``eng_save_unconverged_commit``, ``eng_save_solution_before_stop``,
       ``eng_save_kept_solution_cap``, ``eng_save_144_erased_unconverged``
     - A save keeps only the kept decision that can still be committed: the
       best unconverged decision when no solution is kept (first and last
       case), the best solution otherwise, one found on the last iteration
       before the stop in the second case. Another window runs on the engine
       between the save and the restore, so the region that was not saved
       holds other data. Each window then ends at its cap and commits the
       decision it saved, so the restored region is what leaves the engine,
       bit-exact against the uninterrupted run.
     - M: Engine access port, Legs, scans and stopping
     - runs in ``make test``
   * - ``eng_trunc_meets_solution``, ``eng_trunc_in_final_scan``,
       ``eng_trunc_meets_cap_solution``, ``eng_trunc_meets_cap_unconverged``
     - A truncation request in the last iteration before the window ends on
       its own (S reached, the cap with and without a kept solution), or in
       its final scan. The window ends as uninterrupted, with the truncated
       bit clear.
     - I: Correction output; M: Truncation
     - runs in ``make test``
   * - ``top_guard_run_check``, ``top_guard_run_variable``,
       ``top_guard_run_scan``
     - One never-converging window runs alone on an engine. Its period
       register puts its truncation point so that the truncation request
       reaches the engine within 10 cycles of the iteration tick before a
       check phase (iteration 14), between 36 and 62 cycles after the tick,
       which is the middle of a variable phase (iteration 11), or in the
       final scan after the last iteration of a window at a cap of 16. From
       the trace the check confirms where the request fell. The first two
       windows end at the next iteration boundary with the truncated flag
       and an iteration count equal to the engine's ticks, and the third
       ends on its own at its cap with the flag clear. Each must be
       committed by its deadline with the late flag clear, and its frame
       and the next window's frame (which takes its carry) equal the model
       cut where the window ended.
     - M: Truncation
     - runs in ``make test``
   * - ``top_guard_waiting``, ``top_guard_preempted``, ``top_guard_saving``
     - Never-converging windows hold the engines. A window with a deadline
       400 cycles after its ready time is never dispatched and must be
       folded into the carry, with legs 0, by its deadline. A
       never-converging window that is stopped for a weight-8 window waits
       preempted (at least 100 cycles after its save ends) until its
       truncation point and must be committed from its context by its
       deadline. In the saving case the same window's deadline is 38
       cycles clear of the stop cut-off when the stop is asked. While it is
       saved, its stream's next window and four windows of other streams,
       due before it, become ready, so its rank and second window move its
       lane point past the save, and it must be offered for its commit from
       the context within the decision latency of the save's end. The four
       other windows are folded, each by its own deadline.
     - M: Truncation, Context memory
     - runs in ``make test``
   * - ``top_guard_stop_cutoff``
     - A never-converging window is asked to stop for a weight-8 window,
       with its deadline about 34 cycles clear of the stop cut-off (its
       leg end, a scan and a save at their bounds, and two lane commits).
       Before the stop lands, a window of another stream, due before it and
       never dispatched, becomes ready, which moves the cut-off by one lane
       commit. The stop request must turn into a truncation request within
       the leg, the engine must never report stopped, and the window must
       be committed from its engine, truncated, by its deadline, as must
       the other stream's fold.
     - M: Preemption, Truncation
     - runs in ``make test``
   * - ``top_guard_commit_restore``, ``top_guard_fold_loads``,
       ``top_guard_overload_pair``
     - Commits without an engine beside other context traffic. Two
       never-converging windows are stopped for two weight-8 windows, and
       when the shorter of these ends, one is restored while the other,
       past its truncation point, is committed from its context
       (``EXPECT_BESIDE CTXC RESTORE``). Four never-converging windows
       reach their cap together and four new windows load on the engines
       they free while a never-dispatched window is folded, with at least
       four loads under way when its fold is offered. A never-converging
       window waits preempted while a nominal window, never dispatched, has
       its deadline 28 cycles later, so both commits share the lane. Every
       window named must be committed by its deadline with the late flag
       clear.
     - M: Context memory, Truncation
     - runs in ``make test``
   * - ``top_guard_gap_pair``
     - Four never-converging windows hold the engines, and one round packet
       after a gap of four makes two windows of one stream ready, both due
       380 cycles later. Both must be folded into the carry, the first
       committed before the second, each by its deadline, and the stream's
       third window must decode with the carry of both folds.
     - M: Truncation, Scheduler
     - runs in ``make test``
   * - ``top_guard_linger``
     - Four never-converging windows hold the engines. A stream whose
       rounds come every 150 cycles, with a period register of 100, has its
       first window folded at its truncation point without an engine, and
       its next window becomes ready 200 cycles after that window's
       deadline. The stream must stay backlogged across the gap, so it keeps
       its credit (``a_linger_after_truncation``, and the replay's deficits
       at every top-up), and both windows must be folded by their
       deadlines.
     - M: Deficit and balance, Truncation
     - runs in ``make test``
   * - ``top_guard_idle_cap``
     - A stream whose first window was folded at once is idle for about
       14,000 cycles. Its next window needs the cap of 200 and becomes
       ready within 40 cycles of the leg starts of all four
       never-converging windows on the engines. A stop must be requested
       within 40 cycles of its ready time (the stream takes its quantum at
       once), and the window must reach its cap, untruncated, by its
       deadline.
     - M: Deficit, Isolation
     - runs in ``make test``
   * - ``top_guard_load_abort``
     - Four weight-8 windows stop the four never-converging windows at one
       leg boundary and load beside their four saves. The one with the
       shortest deadline is dispatched 30 cycles inside its dispatch limit.
       While it loads, its stream's next window and five windows of other
       streams, due before it and never dispatched, become ready, so its
       loading point passes before its contended save releases the engine.
       Its load must be aborted (``LOAD_ABORT`` on its engine and no start
       before it), the window must be folded into the carry with legs 0 by
       its deadline, the five folds must each be on time, and its stream's
       next window must decode with that carry, which differs from the
       carry of a cut on the engine.
     - M: Dispatch and load, Truncation
     - runs in ``make test``
   * - ``top_guard_lane_gap_burst``, ``top_guard_lane_burst_159``,
       ``top_guard_lane_burst_330``, ``top_guard_lane_burst_547``
     - Bursts of commits from the lane with the consumer ready in every
       cycle (``CONSUMER 100`` with ``CONSUMER_NO_STALL``, under which the
       run fails if ``m_axis_tready`` is ever low beside a valid beat). All
       sixteen streams run never-converging windows. In the gap burst,
       rounds 7 to 10 are dropped in every stream at the rated period, so
       one packet per stream makes two windows ready at once, and a third
       window follows a period later. In the other three every stream sends
       rounds 0 to 7 at the same cycles, with ``PERIOD`` 159, 330 or 547,
       so sixteen windows are ready within about 160 cycles. Every window
       must be committed by its deadline with the late flag clear, and at
       least 8 must be offered to the lane. The check lists each lane
       commit with its rank, point and cycles from offer to commit, and for
       each late window the lane commits that went ahead of it after its
       point.
     - I: Correction output; M: Deadline guard, Commit
     - runs in ``make test``, ``top_guard_lane_burst_159_guard`` fails
       below the specification's ``PERIOD`` limit (known issue)
   * - ``top_share_burst_legs8``, ``top_share_burst_legs8_staggered``
     - One class of the 72-qubit code with legs of 8 and never-converging
       windows, S of 4, ``PERIOD`` 4,000 and the consumer always ready.
       Stream 0 has weight 8 and cap 120, and streams 1 to 15 have weight 1
       and cap 34. Every stream sends seven rounds. Then, with all engines
       idle, the eighth rounds of streams 1 to 15 go out back to back and
       stream 0's right after them, so sixteen windows are ready within
       about 100 cycles. They need 630 iterations against about 850 that
       the engines give by the deadlines, and each is within its weighted
       share. Every window must run to its cap and be committed by its
       deadline, neither truncated nor late, and the generator fails unless
       the model decode of each one runs to its cap unconverged. In the
       staggered test the eighth rounds come 16 cycles apart, so the
       engines reach their leg boundaries out of step.
     - M: Isolation, Preemption
     - runs in ``make test``
   * - ``top_share_burst_equal4``
     - The traffic of ``top_share_burst_legs8`` with all sixteen streams at
       weight 4 and cap 40, sent back to back. Each stream's quantum is a
       leg of 8, so every waiting stream holds a leg of credit, and every
       window fits its share from its ready time on. Every window must run
       to its cap and be committed by its deadline, neither truncated nor
       late (review entry 59).
     - M: Isolation, Preemption
     - runs in ``make test``
   * - ``top_guard_lane_gap_pairs``
     - Sixteen streams of the 288-qubit code with never-converging windows,
       cap 200, legs of 8, S of 1, ``PERIOD`` 4,000 and the consumer always
       ready. Every stream sends rounds 0 to 6, drops rounds 7 to 10 and
       sends round 11, which makes two windows ready at once. The sixteen
       round-11 packets go out back to back and rounds 12 to 14 follow at
       the period, so all 32 windows are due 16,000 cycles after round 11
       and no third window joins them. Every window must be committed by
       its deadline with the late flag clear, and at least 8 must be
       offered to the lane.
     - I: Correction output; M: Deadline guard, Commit
     - runs in ``make test``
   * - ``top_resume_first_cycle``
     - Twelve streams of the 72-qubit code (legs of 8, cap 200, S of 4)
       drawn from the case's seed: weights 1 to 3 and 8 on two streams,
       round periods of 300 to 600 cycles programmed as each stream's
       ``PERIOD``, seven streams fed random rounds and five at 1%, a burst
       of seven rounds from every stream and then one round a period, and
       gaps of one to four rounds in a few streams. The short deadlines
       keep windows stopping, resuming and leaving from the lane. Stream
       11's ``PERIOD`` is 381 for its window 15 alone. That window's save
       ends with no load beside it while the only other candidate, a
       preempted window of stream 4, sits in the third class, so stream 11
       is offered the freed engine as a resume in its first preempted
       cycle, 600 cycles before its deadline at rank 1. This lies between
       its resume cut-off (522) and the new-window cut-off of its rank
       (706). The run must pass every checker and the replay, and
       ``_resume`` needs at least one resume offered in a head's first
       preempted cycle inside its resume cut-off and past the new-window
       cut-off of its rank.
     - M: Deadline guard, Dispatch
     - runs in ``make test``
   * - ``top_soft_mixed``
     - Soft and hard streams side by side: a soft and a hard stream on
       class 0, a soft and a hard stream on class 1 with another soft table,
       and a hard stream of the 72-qubit code on class 2. Every frame is
       bit-exact, and the generator fails unless the codes change at least
       one window of each soft stream against the same rounds decoded hard.
     - I: Syndrome input; M: Soft syndrome input
     - runs in ``make test``
   * - ``top_soft_bad_length``
     - A hard-length packet and a packet one confidence beat short on a soft
       stream, and a soft-length packet on a hard stream, each carrying the
       next round's number. Each is dropped with ``BAD_LENGTH`` and the
       beats received as its detail, and the next packet is taken as the
       same round, so every frame is still bit-exact.
     - I: Syndrome input
     - runs in ``make test``
   * - ``top_soft_mode_switch``
     - While a hard stream's rounds come in, the host writes ``INPUT_MODE``
       to make it soft, once alone and once together with the bit of a
       disabled stream. Both writes return SLVERR and log ``MODE_REFUSED``
       (stream 0, detail 0x0024), the register reads back unchanged and the
       stream's window decodes hard. A write that sets only the disabled
       stream's bit is taken. Once the hard window is committed the host
       disables the stream, sets its bit and enables it again, and the new
       sequence is taken as soft packets and decodes as soft windows, which
       the generator checks differ from a hard decode. A soft stream runs
       beside it throughout.
     - I: Registers, Streams
     - runs in ``make test``
   * - ``top_soft_gap``
     - Soft streams with a gap of two rounds and a gap of one, and a hard
       stream with a gap of one. ``GAP`` is logged with its size, the
       missing rounds are erased, and every frame is bit-exact with the
       missing rounds' codes taken as 0.
     - I: Input processing; M: Soft syndrome input
     - runs in ``make test``
   * - ``top_soft_load_beside_save``
     - Three pinned windows and an over-share window hold the engines when
       a weight-8 soft window becomes ready, so the over-share window is
       stopped and the soft window is loaded beside its save. The trace must
       show the load dispatched inside the save with no other context
       activity from the stop to the start, and the start exactly 1 cycle
       after the release, the cycle in which the save ends (*M* Dispatch,
       Isolation and Cycle counts, where the latest start's cost counts the
       same cycle). The load checker asserts the context manager's soft
       load bound, and every frame is bit-exact.
     - M: Soft syndrome input, Dispatch and load
     - runs in ``make test``
   * - ``top_soft_disable_load``
     - The streams of ``top_disable_load_beside_save`` with the weight-8
       stream on soft input. Its stream is disabled while its new window
       loads beside the save, and the trace must show the disable after the
       first code read of the load was taken and before the eighth answer.
       The load must be aborted without a start pulse, and no engine may
       run the stream before it is enabled again. The window leaves no
       frame, no log entry and no count, and the new soft sequence decodes
       from a zero carry, which the old window's decision would change.
     - I: Streams; M: Soft syndrome input, Disable and errors
     - runs in ``make test``
   * - ``top_soft_disable_restore``
     - The streams of ``top_disable_in_restore`` with the over-share stream
       on soft input. The host disables its stream 70 cycles after it sees
       the restore of the preempted window dispatched. In the measured run
       this was past the context reads, so the restore completed, with 2
       code reads taken after the disable, and the scheduler then aborted
       the engine. The checks are those of ``top_soft_disable_load``
       without the load abort, and at least one save.
     - I: Streams; M: Soft syndrome input, Disable and errors
     - runs in ``make test``
   * - ``top_soft_disable_restore_early``
     - As ``top_soft_disable_restore``, with the disable 3 cycles after
       the host sees the restore dispatched, while the restore still reads
       the context and its first code reads are on their way. The restore
       must leave with a load abort and no resume, and no engine may run
       the stream before it is enabled again.
     - I: Streams; M: Soft syndrome input, Disable and errors
     - runs in ``make test``
   * - ``top_soft_four_loads``
     - Four pinned windows of the 288-qubit code hold the engines and end
       within a few cycles of each other, as in ``top_four_finish``. Four
       soft windows on two classes become ready in the blockers' last leg
       and wait, and eight more soft streams send rounds back to back from
       the planned end of the blockers on (none of them completes a
       window). The scheduler takes one dispatch every third cycle (four
       engines that entered DONE within one cycle were given new windows at
       3-cycle steps), so the four are dispatched back to back within 9
       cycles, the closest to consecutive cycles that it allows. The trace
       must show that, each load within 200 cycles, and at least 32 input
       beats taken while they load. Every frame is bit-exact.
     - M: Soft syndrome input, Dispatch and load
     - runs in ``make test``
   * - ``top_soft_preempt_resume``
     - The streams of ``top_preempt_resume`` with the three over-share
       streams and the weight-8 stream on soft input. At least two saves
       and one resume on another engine, and every frame equals the
       uninterrupted decode, so the codes read again from the ring at each
       restore are the window's own.
     - M: Soft syndrome input, Context memory
     - runs in ``make test``
   * - ``top_soft_table_rewrite``
     - The streams of ``top_restore_old_copy`` on soft input. Once the
       over-share soft window of class 1 is saved, the host rewrites only
       the soft table of class 1 and commits it. The saved window is
       restored on the old copy beside the load of a new soft window on the
       new copy, and each decodes with its own copy's table, which the
       generator checks changes the new window.
     - M: Soft syndrome input, Code tables
     - runs in ``make test``
   * - ``top_soft_streams``, ``top_soft_streams_reset``
     - Two soft streams and a hard stream, bit-exact. The second test runs
       the scenario with ``rst_n`` asserted in mid-traffic, after two
       confidence beats of a soft packet past the middle, offers a whole
       soft packet from the first cycle after the reset, expects every beat
       taken and a single ``BAD_LENGTH`` entry (the reset cleared
       ``INPUT_MODE``), and after another reset runs the scenario again,
       which starts by reading ``INPUT_MODE`` as 0.
     - I: Reset, Syndrome input
     - runs in ``make test``
   * - ``top_soft_cap``
     - A soft stream whose windows run to their cap of 200 beside seven
       nominal soft streams with a round period of 1,200 cycles programmed
       as their ``PERIOD``. Every frame is bit-exact with the late and
       truncated flags compared, ``MISSES`` reads 0 for every stream and no
       ``DEADLINE`` entry is logged.
     - M: Soft syndrome input, Scheduler
     - runs in ``make test``
   * - ``top_*_sched``, ``top_*_frames``, ``top_*_counters``,
       ``top_*_stop``, ``top_*_guard``, ``top_*_offer``, ``top_*_resume``,
       ``top_fairness_share``, ``top_fairness_whole``, ``top_fairness_order``,
       ``top_fairness_idle``, ``top_overload_overload``, ``top_*_share_check``
     - The checks after each sharing run described under Scheduler trace.
       ``_whole`` holds each stream's share over the whole run to 3% of its
       weighted share, ``_order`` fails any interval in which a heavier
       weight got fewer iterations than a lighter one, ``_idle`` fails any
       engine time spent idle beside a dispatchable window past the decision
       latency, ``_stop`` checks the stop of the stop-rule tests,
       ``_guard`` the point of each deadline guard test, ``_offer`` the
       trains of announcements of the offer tests and ``_resume`` the resume
       offered in a head's first preempted cycle.
     - M: Scheduler
     - runs in ``make test``

The tests of preemption and truncation above also check the late flag of
every frame against a deadline that the testbench traces itself: the ready
time is the cycle of the scheduler's ``win_valid`` less ``win_lag``, the
period is the one programmed at that cycle, and the commit cycle is the
commit unit's ``cnt_window_inc`` pulse for the stream. The log lists how many
frames were committed within two cycles of their deadline, so the edges
covered by a run can be read there.

Cover points
------------

Each cover point is listed with the tests meant to reach it. The
covergroups of ``make coverage`` (see Coverage below) count most of them,
and its report tells which are reached.

.. list-table::
   :header-rows: 1
   :widths: 12 48 40

   * - Area
     - Cover point
     - Expected from
   * - engine
     - all-zero exit at iteration 0
     - ``eng_zero``, ``eng_144_rates``
   * - engine
     - solution on the last iteration of a leg
     - ``eng_cap_solution``
   * - engine
     - solution at the cap, and a kept solution committed at the cap
     - ``eng_cap_solution``
   * - engine
     - S reached, for each S from 1 to 4
     - ``eng_288_rates``, ``eng_144_rates``, ``eng_144_basic``
   * - engine
     - unconverged at the cap, best unconverged decision committed
     - ``eng_budget_cap200``, ``eng_288_rates``
   * - engine
     - every stop rule: zero exit, solution reaching S, solution ending a
       leg, better unconverged count, cap with and without a solution, leg
       length reached
     - all engine tests
   * - engine
     - erasure flag on each of rounds 0 to 7, and on a pinned measurement
       prior
     - ``eng_erasure``, ``eng_zero``, ``eng_small_basic``
   * - engine
     - pinned variables of both signs, in every position kind
     - ``eng_pinned``, ``eng_small_basic``
   * - engine
     - unused ports on padding checks and on empty slots of real checks
     - ``eng_small_basic``, ``eng_deg2_basic``
   * - engine
     - schedule broadcast into the engines' cache at a copy commit (no
       test commits an unwritten copy that needs no broadcast)
     - ``top_one_stream_288``, ``top_stale_schedule``
   * - ingest
     - every packet error: ``BAD_TDEST``, ``BAD_LENGTH`` short and long,
       ``DISABLED``, ``HALTED``, ``SYNC_LOST`` by a long gap and by a
       duplicate, ``RING_FULL``
     - ``top_packet_errors``
   * - ingest
     - gaps of 1, 2, 3 and 4 rounds
     - ``top_gaps``, ``top_dropped_round``, ``top_random_mix_a``,
       ``top_random_mix_b``
   * - scheduler
     - sixteen streams of different periods and deadlines on four engines
     - ``top_random_mix_a``, ``top_random_mix_b``
   * - ingest
     - ring full, and input held back by an engine load
     - ``top_packet_errors``, ``top_four_engines``
   * - host
     - every SLVERR case: unmapped read and write, read-only write, partial
       ``wstrb``, out-of-range value, refused class, refused enable, busy
       copy, invalid prior, commit while a commit is busy
     - ``top_refused_graph``, ``top_registers``, ``top_copy_busy``,
       ``top_host_limits``
   * - host
     - every register read and written where it can be, with write and
       address in both orders
     - ``top_registers``, ``top_axil_overlap``
   * - host
     - a second write address, write data or read address offered while
       one is open, a read taken while a write is open, write data in the
       same cycle as its address, B and R held by the host
     - ``top_axil_overlap``
   * - host
     - error log full, overflow flag, push and pop in one cycle
     - ``top_host_limits`` (full and overflow), none yet for a push and a
       pop in one cycle
   * - host
     - a counter read and a counter clear in the cycle of an increment
     - ``top_counter_edges``
   * - host
     - errors from two sources in one cycle
     - ``top_errors_same_cycle``
   * - commit
     - frame held by backpressure while the output buffer is full
     - ``top_four_engines``
   * - commit
     - a finished window held by backpressure past its deadline
     - ``top_late_backpressure``
   * - commit
     - two engines finishing in one cycle
     - ``top_four_engines``, ``top_four_finish`` (all four)
   * - reset
     - ``rst_n`` during a packet, a frame and an engine load
     - ``top_four_engines_reset``
   * - ingest
     - packets of a soft and a hard stream taken, a hard-length packet on a
       soft stream and a soft-length packet on a hard stream
     - ``top_soft_mixed``, ``top_soft_bad_length``, ``top_soft_packets``
   * - host
     - an ``INPUT_MODE`` write taken and one refused
     - ``top_soft_registers``, ``top_soft_mode_switch``
   * - context
     - a soft window loaded and a soft window restored
     - ``top_soft_mixed``, ``top_soft_preempt_resume``
   * - context
     - a soft stream disabled while its window's codes are read, in a load
       beside a save and in a restore
     - ``top_soft_disable_load``, ``top_soft_disable_restore``,
       ``top_soft_disable_restore_early``
   * - engine
     - every code 0 to 15 looked up in a soft window
     - ``eng_soft_288_readout``

The vector format has no field for ``wstrb``, so the partial-write case needs
a directed check in the top-level testbench.

Coverage
--------

``make coverage`` is the test step of CI. It builds the engine and
top-level testbenches again with Verilator's line and user coverage
(``--coverage-line --coverage-user``) into ``build/cov_eng_tb`` and
``build/cov_top_tb``, with the covergroups of ``dv/cov`` and the port toggle
points bound into the units. Lines and branches are counted in the RTL
only (``dv/cov/hb_cov.vlt``), because counters in the testbench, the
checkers and the cover points would slow every run for figures that the
report does not read.

The two builds measure different units. The engine build counts the lines
and branches of the engine units (``hb_eng``, ``hb_cnu``, ``hb_vnu``,
``hb_emem`` and ``hb_relay``), and the engine cases and the short accuracy
run are their only measure. The top-level build leaves every file of
``rtl/eng`` out (``dv/cov/hb_cov_top.vlt``) and counts the shared units
(``hb_top``, ``hb_ing``, ``hb_ctab``, ``hb_sched``, ``hb_ctx``, ``hb_cmt``
and ``hb_csr``). The library cells of ``rtl/lib`` are counted in both. We
split it this way because four engines full of counters made the top-level
build and its runs much slower, while the engine testbench reaches every
engine unit on its own. Port toggle points and covergroups are not
affected, and each is still bound into every build that compiles its unit.

``make coverage`` runs every scenario of ``make test`` on these
builds through ``dv/run_tests.py --coverage``, so in CI every test
runs once and its verdict is checked as in ``make test``. Every simulator
run writes its own data file into ``build/cov/data``, and the verdicts go to
``build/cov/test_results.json``. ``dv/cov/cov_report.py`` merges the data
files with ``verilator_coverage``, prints the figures per unit and writes
the full report, with every bin and every line not reached, to
``build/cov/coverage_report.txt`` and annotated sources to
``build/cov/annotated``. ``make test`` stays for day-to-day work, because
its plain builds compile and run faster.

``make mutants`` takes the verdicts of the later of the two runs, the
plain one in ``build/test_results.json`` or the coverage one, and refuses
to start when a testbench or a file under ``rtl``, ``dv/tb``, ``dv/sva``,
``dv/model`` or ``dv/tests/cases`` (and, for the coverage run, the cover
points in ``dv/cov``) is newer than those verdicts. The mutant copies still
build without coverage.

The coverage builds have their own simulation loop
(``dv/cov/hb_cov_main.h``). It lets ``$fatal`` end a failing run instead of
exiting at once, so a failing test still writes its data, and a test listed
as a known issue keeps its share. Coverage runs are slower, so they get
three times the time-outs of ``make test``.

The target fails when a test fails, when a run leaves no data file or one
that does not parse, when a covergroup or a port bit of ``hb_top`` or
``hb_eng`` has no data, when an exclusion does not hold (see Exclusions),
and when a cover point is missing (see Covergroups). Each unit also gets a
verdict ``coverage_<unit>``, which fails under the requirements' floor of
90% of lines or 90% of branch arms. Our own goal of 95% of lines per unit
is printed beside each unit as met or missed, and a miss of the goal alone
does not fail the target. A unit under the floor fails the target unless
it is listed in ``dv/tests/known_issues.txt``.

What is counted
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Measure
     - What counts
   * - lines
     - Every source line of the RTL that Verilator's line coverage names in
       a statement block or a branch arm. A line is covered once a point
       that names it is reached in any run. Points are summed over
       instances and parameter variants, and for ``rtl/lib`` over both
       testbenches. The engine units are counted on the engine testbench
       only.
   * - branches
     - Every arm that Verilator's line coverage counts: both arms of every
       ``if``, including an ``else`` that is not written, every ``else
       if``, every ``case`` item including ``default``, and both arms of
       every ``?:``. An arm is covered once it is taken.
   * - port toggles
     - Every bit of every port of ``hb_top`` and ``hb_eng``, rising and
       falling. The engines of both testbenches are summed, so an engine
       port bit counts once any engine has toggled it.
   * - covergroup bins
     - The hit count of every bin, read from the data file, because
       ``get_coverage()`` returns 0 in this Verilator. A bin that is never
       hit is listed by name.

We do not use Verilator's toggle coverage, because it instruments every
signal of the design and made the top-level coverage build two and a half
times the size of the plain one. ``dv/cov/gen_port_cov.py`` instead writes
one small module per port of ``hb_top`` and ``hb_eng`` into
``build/cov``, bound into the module. It compares the port with its last
value on both clock edges, so the clock port toggles too, and reports a
``rise_<bit>`` and a ``fall_<bit>`` cover point per bit at the end of the
run. A change that is undone within half a clock period is not counted.

A unit is a group of RTL files: ``hb_ing`` (``hb_ing*.v``), ``hb_ctab``
(``rtl/ctab``), ``hb_sched`` (``hb_sched*.v``), ``hb_ctx`` (``hb_ctx*.v``),
``hb_cmt`` (``hb_cmt*.v``), ``hb_csr`` (``hb_csr*.v``), ``hb_cnu``
(``hb_cnu*.v``), ``hb_vnu`` (``hb_vnu*.v`` and ``hb_gamma_hash.v``),
``hb_emem`` (``hb_emem*.v``), ``hb_relay`` (``hb_relay*.v``) and lib
(``rtl/lib``). ``hb_eng.v`` and ``hb_top*.v`` (the top level and its shared
SRAMs) are reported as units of their own. The report fails on an RTL file
that belongs to none.

Exclusions
~~~~~~~~~~

Exclusions are listed in ``dv/cov/exclusions.txt``, one a line with its
reason, and are taken out of both the count and the total. Only code that
no input can reach is excluded. As in the mutant table, an exclusion is
keyed on the code text of an RTL line (the line without its comment and
outer blanks) rather than its number, and takes either the whole line or
one branch arm that starts on it. Port bits are named by module, port and
range. An exclusion then follows its line when other lines move. The report
fails when the text of an exclusion is not found or is found on more than
one line of its file, when an exclusion matches no coverage point, and
when a run reaches an excluded line, arm or port bit.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Excluded
     - Reason
   * - ``hb_ctab.v``, the ``else`` of the gamma table word in the
       parameter write
     - Only gamma table words reach that ``default`` arm. Size, offset,
       gamma and leg length have their own arms, priors go to the
       converter, and unmapped words are refused before.
   * - ``hb_ctab.v`` and ``hb_csr.v``, ``default`` of the host access state,
       and ``hb_cmt_lane.v`` and ``hb_cmt_ctxl.v``, ``default`` of the lane
       state
     - The state register only ever holds one of its named states.
   * - ``hb_relay_seq.v``, the move to ``SeqHold``
     - A check phase ends one cycle after the scan beside it, so the
       sequencer never waits for a scan. The state guards against a phase
       that ends earlier than the pipeline allows.
   * - ``hb_eng`` port ``eng_result[23:20]``
     - Reserved bits of the engine result, tied to zero.

Covergroups
~~~~~~~~~~~

The covergroups sample unit ports wherever they can, so a rewrite of a
unit that keeps its ports keeps them working. Four of them also need a
few internal signals, each connected in a bind file of its own
(``dv/cov/hb_*_cov_bind.sv``): the class of the scheduler's pick and its
offer, the free slot of each commit lane, the scan rules and pass ends
of the relay, and the registered code row of a soft window's lookup. Verilator ignores ``binsof``, so a combination that some
cases cannot reach is a named bin of its own rather than a cross with
ignored bins.

The table below names every cover point and bin of the covergroups, and
its bins are the cover points of this plan that ``make coverage`` checks. A
cross such as ``cp_class`` by ``cp_resume`` has one bin per pair, named as
Verilator names it (``urgent_x_new_window``). In the scheduler, ``eligible``
is a window within its stream's share and ``other`` any other window.

A cover point is missing, and the verdict ``coverage_cover_points`` fails,
when a bin of the table has no data, when the data hold a covergroup or
bin that the table does not list, when a bin has no hit and is not in the
table of bins not hit under Results, or when a bin in that table is hit.
A bin that no test hits is thus allowed only with its reason written down,
and the list of such bins is kept exact. The known-issues list does not
excuse a bin. The table of the Cover points section above is written for
readers and is not read by the report. Most of its rows are counted by the
bins below. The others (for example ``rst_n`` during a packet) have no bin,
and nothing but the tests named there is meant to reach them.

.. list-table::
   :header-rows: 1
   :widths: 20 26 54

   * - Covergroup
     - Sampled
     - Points and bins
   * - ``cg_sched_dispatch``
     - each dispatch taken by the context manager, with the class of the
       pick, the idle and stopped engines, and any stop request
       outstanding
     - * ``cp_class``: ``urgent``, ``eligible``, ``other``
       * ``cp_resume``: ``new_window``, ``resume``
       * ``cp_idle``: ``one``, ``two``, ``three``, ``four``
       * ``cp_stopped``: ``none``, ``some``
       * ``cp_stop_outstanding``: ``none``, ``some``
       * ``x_class_resume``: ``cp_class`` by ``cp_resume``
       * ``x_class_idle``: ``cp_class`` by ``cp_idle``
       * ``x_class_stopped``: ``cp_class`` by ``cp_stopped``
       * ``x_class_stop_outstanding``: ``cp_class`` by
         ``cp_stop_outstanding``
   * - ``cg_sched_stop``
     - each stop request, once its engine leaves RUNNING, with the class
       that asked and the engines running at the request
     - * ``cp_class``: ``urgent``, ``eligible``
       * ``cp_outcome``: ``stopped``, ``window_ended``, ``aborted``
       * ``cp_running``: ``one``, ``two``, ``three``, ``four``
       * ``x_class_outcome``: ``cp_class`` by ``cp_outcome``
   * - ``cg_sched_trunc``
     - each truncation and abort
     - * ``cp_kind``: ``running``, ``never_dispatched``, ``preempted``,
         ``abort_running``
   * - ``cg_ctx_overlap``
     - each cycle with a context access (a restore writes through the
       access port or the wide context port, a save reads through either)
     - * ``cp_overlap``: ``load_only``, ``restore_only``, ``save_only``,
         ``commit_only``, ``load_and_save``, ``restore_and_save``,
         ``load_and_commit``, ``restore_and_commit``, ``save_and_commit``,
         ``load_save_and_commit``, ``restore_save_and_commit``,
         ``load_and_restore``
   * - ``cg_ctx_trunc``
     - each commit without an engine
     - * ``cp_kind``: ``never_dispatched``, ``preempted``
       * ``cp_save``: ``alone``, ``during_save``
       * ``x_kind_save``: ``cp_kind`` by ``cp_save``
   * - ``cg_ctx_soft``
     - each dispatch of a soft stream's window taken, as a new window or a
       resume
     - * ``cp_window``: ``soft_load``, ``soft_restore``
   * - ``cg_ctx_code``
     - each answer of the code ring to the context manager
     - * ``cp_response``: ``good``, ``tag_error``
   * - ``cg_ing_error``
     - each ingest error (a bad length is short or long against the
       stream's own mode)
     - * ``cp_kind``: ``bad_tdest``, ``bad_length_short``,
         ``bad_length_long``, ``ring_full``, ``gap``,
         ``sync_lost_long_gap``, ``sync_lost_stale``,
         ``sync_lost_duplicate``, ``disabled``, ``halted``
   * - ``cg_ing_gap``
     - each ``GAP``, by missing rounds
     - * ``cp_rounds``: ``one``, ``two``, ``three``, ``four``
   * - ``cg_ing_packet``
     - each packet end, by syndrome words and whether the last one is full
       (m a multiple of 64)
     - * ``cp_shape``: ``one_word_partial``, ``one_word_full``,
         ``two_words_partial``, ``two_words_full``, ``three_words_partial``
   * - ``cg_ing_ready``
     - each beat that waited for ``s_axis_tready``, by cycles waited
     - * ``cp_wait``: ``one``, ``two``, ``three``, ``four``
   * - ``cg_ing_mode``
     - each packet end of the stream's own length on an enabled stream, by
       the stream's input mode
     - * ``cp_mode``: ``hard_stream``, ``soft_stream``
   * - ``cg_ing_mode_length``
     - each ``BAD_LENGTH`` whose beat count is that of the other input mode
     - * ``cp_length``: ``hard_length_on_soft``, ``soft_length_on_hard``
   * - ``cg_vnu_soft_code``
     - each cycle of a soft window's code row in the lookup stage of a
       measurement node, once for every code value in the row
     - * ``cp_code``: ``code_0``, ``code_1``, ``code_2``, ``code_3``,
         ``code_4``, ``code_5``, ``code_6``, ``code_7``, ``code_8``,
         ``code_9``, ``code_10``, ``code_11``, ``code_12``, ``code_13``,
         ``code_14``, ``code_15``
   * - ``cg_cmt_lanes``
     - each cycle with a lane reading, by lanes reading at once
     - * ``cp_lanes``: ``one``, ``two``, ``three``, ``four``, ``five``
       * ``cp_output_held``: ``flowing``, ``held``
       * ``x_lanes_output``: ``cp_lanes`` by ``cp_output_held``
   * - ``cg_cmt_banks``
     - each cycle with a full output bank, and whether an engine in DONE
       waits behind its full bank
     - * ``cp_full_banks``: ``one``, ``two_or_more``
       * ``cp_output_held``: ``flowing``, ``held``
       * ``cp_done_waiting``: ``no``, ``yes``
       * ``x_full_output``: ``cp_full_banks`` by ``cp_output_held``
   * - ``cg_cmt_finish``
     - each cycle in which engines enter DONE, by engines
     - * ``cp_engines``: ``one``, ``two``, ``three``, ``four``
   * - ``cg_relay_scan``
     - each scan of a decision pass, by the rule it meets
     - * ``cp_rule``: ``zero_exit``, ``solutions_reached``,
         ``solution_ends_leg``, ``fewer_unsatisfied``, ``no_better``
   * - ``cg_relay_pass``
     - each decision pass that ends
     - * ``cp_rule``: ``cap``, ``leg_length``, ``next_iteration``
   * - ``cg_relay_end``
     - each window that leaves RUNNING, by its end and the request seen in
       the window
     - * ``cp_end``: ``zero_exit``, ``solutions_reached``,
         ``cap_converged``, ``cap_unconverged``, ``truncated_converged``,
         ``truncated_unconverged``, ``integrity``, ``stopped``, ``aborted``
       * ``cp_request``: ``none``, ``stop``, ``truncate``, ``abort``
   * - ``cg_relay_request_met``
     - each stop request that the window's own end overtakes
     - * ``cp_end``: ``zero_exit``, ``solutions_reached``,
         ``cap_converged``, ``cap_unconverged``
   * - ``cg_csr_write``
     - each write response, by register kind and response, the order of
       address and data, and B held
     - * ``cp_case``: ``read_only_refused``, ``unmapped_refused``,
         ``partial_strobe_refused``, ``irq_clear_okay``,
         ``irq_enable_okay``, ``write_only_okay``, ``write_only_refused``,
         ``mode_okay``, ``mode_refused``, ``stream_okay``,
         ``stream_refused``, ``class_param_okay``,
         ``class_param_refused``, ``schedule_okay``, ``schedule_refused``
       * ``cp_order``: ``address_first``, ``data_first``, ``same_cycle``
       * ``cp_refused``: ``okay``, ``slverr``
       * ``cp_held``: ``taken``, ``held``
       * ``x_order_response``: ``cp_order`` by ``cp_refused``
   * - ``cg_csr_read``
     - each read response, by register kind and response (the error log
       with an entry or empty, the level register full or overflowed), a
       read while a write is open, and R held
     - * ``cp_case``: ``status_okay``, ``errlog_entry``, ``errlog_empty``,
         ``level_full``, ``level_overflow``, ``irq_okay``,
         ``write_only_okay``, ``mode_okay``, ``stream_okay``,
         ``counter_okay``,
         ``class_param_okay``, ``schedule_okay``, ``unmapped_refused``
       * ``cp_during_write``: ``alone``, ``write_open``
       * ``cp_held``: ``taken``, ``held``
   * - ``cg_csr_errors``
     - each cycle with an error, by sources
     - * ``cp_sources``: ``one``, ``two_or_more``

Results
~~~~~~~

The figures below come from ``make coverage JOBS=4`` on the tree with the
soft syndrome input, run on the shared 8-core machine beside other builds
and three layout runs. It took about 40 minutes of wall clock, both
coverage builds included, and merged 108 simulator runs. Every test passed
or failed as a test listed in ``dv/tests/known_issues.txt``, except
``top_soft_packets``, whose vector generation stopped with "a soft window
needs sixteen soft priors" because its classes gave no soft table. The
generator was changed afterwards to give such a class the soft table's
reset value, and the run was not repeated, so that scenario is not in the
figures. Run alone afterwards on the coverage builds of the present tree,
it passed and hit both bins of ``cg_ing_mode_length``. The tree of the run also lacked the later fix of ``hb_ctx_codes.v``
for a soft load aborted by a disable. Every unit met the floor and the
goal.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Lines (%)
     - Branch arms
     - Branch arms (%)
   * - ``hb_ing``
     - 301 of 301
     - 100.0%
     - 133 of 134
     - 99.3%
   * - ``hb_ctab``
     - 446 of 449
     - 99.3%
     - 173 of 175
     - 98.9%
   * - ``hb_sched``
     - 586 of 596
     - 98.3%
     - 224 of 229
     - 97.8%
   * - ``hb_ctx``
     - 762 of 772
     - 98.7%
     - 349 of 356
     - 98.0%
   * - ``hb_cmt``
     - 322 of 324
     - 99.4%
     - 145 of 146
     - 99.3%
   * - ``hb_csr``
     - 311 of 311
     - 100.0%
     - 163 of 164
     - 99.4%
   * - ``hb_cnu``
     - 76 of 76
     - 100.0%
     - 52 of 52
     - 100.0%
   * - ``hb_vnu``
     - 177 of 177
     - 100.0%
     - 106 of 106
     - 100.0%
   * - ``hb_emem``
     - 288 of 288
     - 100.0%
     - 102 of 102
     - 100.0%
   * - ``hb_relay``
     - 345 of 349
     - 98.9%
     - 144 of 146
     - 98.6%
   * - ``lib``
     - 30 of 30
     - 100.0%
     - 21 of 21
     - 100.0%
   * - ``hb_eng``
     - 47 of 47
     - 100.0%
     - 16 of 16
     - 100.0%
   * - ``hb_top``
     - 7 of 7
     - 100.0%
     - 4 of 4
     - 100.0%

The four lines of ``hb_relay`` that the engine testbench misses are listed
below. The engine testbench alone measures ``hb_relay``.

Port toggles reached 524 of 530 points of ``hb_top`` and 3,729 of 3,762 of
``hb_eng``. The bits that never rose or never fell are bits that the
traffic does not move in that direction: the two low address bits of both
AXI4-Lite channels (every access is a whole word), bit 0 of ``BRESP`` and
``RRESP`` (the design answers OKAY or SLVERR), the reserved fields of
``eng_win`` (bits 7 to 4, 47 to 43, 51 and 55 to 53), ``eng_wr_addr[9]``,
``eng_rd_addr[10:8]`` and bits 63 to 48 of ``eng_rd_data``.

Every line of the soft input (``hb_ing_code.v``, ``hb_ctx_codes.v``,
``hb_vnu_soft.v``, ``hb_ctab_soft.v`` and the soft parts of ``hb_csr.v``,
``hb_ing_parse.v`` and ``hb_ctx_ports.v``) was reached. The lines that no
test reached, after exclusions, are listed below with their line numbers in
the tree of that run.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Lines
     - Why no test reaches them
   * - ``hb_relay_dec.v`` 194 and 195
     - A read of the packed decision region (``HB_EA_PACKED``) through
       the engine's access port. No engine case makes one, and the engine
       testbench alone measures ``hb_relay``.
   * - ``hb_relay_seq.v`` 513 and 514
     - The integrity flag of the result, set by ``integrity_err``, which no
       engine case raises.
   * - ``hb_ctab.v`` 476 to 478
     - The SRAM read for a schedule word on the table read port. Since the
       engines cache the schedules, the context manager reads only class
       and soft table words, which come from flops.
   * - ``hb_ctx_save.v`` 170 and 171
     - A failed tag check on a context memory access during a save's copy.
       ``top_context_tag`` flips an owner record, but not while a save of
       that stream runs.
   * - ``hb_ctx_trunc.v`` 353 to 357
     - A failed check of a preempted window's saved record during its
       commit without an engine, and a disable during that record read. No
       test injects a tag fault or times a disable into those cycles.
   * - ``hb_ctx_trunc.v`` 363 to 365
     - A tag error on the ring read for a never-dispatched window's
       commit, which also needs an injected fault.
   * - ``hb_cmt_ctxl.v`` 138 and 139
     - A drop from the context manager after the context lane has asked
       for its commit cycle. The drop follows a failed check of a word
       group, which no test injects at that point.
   * - ``hb_sched_stream.v`` 195 to 198
     - The engine already in DONE or STOPPED when the scheduler sees the end
       of its load. A window would have to end or be stopped within the
       cycle that the load is cleared in.
   * - ``hb_sched_stream.v`` 415 to 418, 424 and 425
     - The limits of the deficit and balance registers (2,047 and -2,048
       iterations). No test holds a stream in credit or debt long enough to
       reach them.

Of the 232 bins, 16 were never hit. The table below lists them with the
reason no test hits them, and ``make coverage`` holds every run to it (see
Covergroups).

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Bins
     - Why no test hits them
   * - ``cg_cmt_banks.cp_full_banks.two_or_more``,
       ``cg_cmt_banks.x_full_output.two_or_more_x_flowing``,
       ``cg_cmt_banks.x_full_output.two_or_more_x_held``
     - No test holds the consumer while frames of more than one lane
       wait, so at most one output bank is full at a time.
   * - ``cg_cmt_finish.cp_engines.four``
     - Engines enter DONE in one cycle only when their windows are timed
       for it, and four never did.
   * - ``cg_cmt_lanes.cp_lanes.five``,
       ``cg_cmt_lanes.x_lanes_output.five_x_flowing``,
       ``cg_cmt_lanes.x_lanes_output.five_x_held``
     - Five lanes read at once only when the context lane passes a word in
       a cycle in which all four engine lanes read. The run that reached it
       had a context commit held at its hand-over while the engines
       finished. With the two-port context bank that commit no longer
       waits, and no test times a context commit into the cycles in which
       four engine lanes read.
   * - ``cg_ctx_code.cp_response.tag_error``
     - A code ring read fails its tag only when the slot is no longer
       stored or the stream's epoch has changed. A disable does neither,
       because only the enable advances the epoch and clears the ring, and
       it is refused until the old window is retired, after its last code
       read. ``top_soft_disable_load``, ``top_soft_disable_restore`` and
       ``top_soft_disable_restore_early`` disable a soft stream during its
       code reads, with 1, 2 and 1 reads taken after the disable, and every
       answer passes its tag (the first two run alone on the coverage
       build gave 15 and 24 good answers and the bin at 0). Only an
       injected fault into the code ring could reach the bin, and no test
       injects one.
   * - ``cg_ing_error.cp_kind.sync_lost_stale``
     - ``top_packet_errors`` loses synchronization by a long gap and by a
       duplicate, and no test sends a stale round number.
   * - ``cg_ing_packet.cp_shape.two_words_full``
     - No test runs a class whose syndrome fills exactly two words.
   * - ``cg_ing_ready.cp_wait.four``
     - No test makes a beat wait four cycles for ``s_axis_tready``.
   * - ``cg_relay_request_met.cp_end.cap_converged``
     - No test times a stop request into the last iteration of a window
       that ends at its cap with a kept solution.
   * - ``cg_sched_stop.x_class_outcome.urgent_x_window_ended``
     - No test has the victim of a stop asked for an urgent window end its
       window in the leg in which the stop would land. Since a window within
       its share over its deadline is stopped only for an urgent window, the
       runs that reached it stop other victims or none.
   * - ``cg_sched_stop.cp_outcome.aborted``,
       ``cg_sched_stop.x_class_outcome.urgent_x_aborted``,
       ``cg_sched_stop.x_class_outcome.eligible_x_aborted``
     - No test aborts a window, by a disable or an integrity error, while
       a stop request to its engine is outstanding.

Planned tests
-------------

A test that waits for a feature that is specified and not built yet is
listed here and stands in the known-issues list until it runs. No test
waits at present.

Formal proofs
-------------

``make formal`` proves ten small units with SymbiYosys and then runs each
proof's harness in Verilator under random stimulus. A harness in
``dv/formal`` instantiates the unit, leaves its inputs free and holds a
reference written from the specifications, not from the RTL. Yosys reads the
harness through ``read_slang``, so a proof uses immediate assertions only.
Each property is written a second time as a concurrent assertion (with
``|->``, ``##`` and ``$past``), and a small testbench per harness
(``dv/formal/*_fv_tb.sv``) drives random stimulus through the harness with
those assertions on. The seeds and lengths of the random runs are in
``dv/tests/cases/formal_sim.txt``.

``dv/formal/run_formal.py`` starts at most ``JOBS`` proofs and runs at a time,
each proof with one solver process, and writes the verdicts to
``build/formal/results.txt``. A proof passes only when SymbiYosys reports
PASS. A counterexample, an induction that does not close, an error or a
time-out of 15 minutes fails the target, and so does a random run that stops
on an assertion or prints no summary.

Every proof is unbounded. A k-induction proof of depth k checks the first k
cycles after reset and shows that any k cycles that meet every assertion are
followed by one that does too. abc pdr finds its own inductive invariant.

The harnesses assume the following.

* ``hb_fifo`` is proved at depths 4 and 3 with 8-bit words. Depth 3 is not a
  power of two, so its pointers wrap before their width runs out. A pop of an
  empty FIFO is ignored, and a push into a full one is taken only with a pop
  in the same cycle. The harness follows one pushed word, picked freely, by
  counting the words ahead of it.
* ``hb_cmt_arb`` sees lanes that keep asking until their commit cycle and
  drop the request in the cycle after it, as ``hb_cmt_lane`` and
  ``hb_cmt_ctxl`` do. The commit cycle comes at most five cycles after a
  lane first asks (M: Commit), and the cover run shows that every lane can
  wait exactly that long.
* ``hb_cnu_node`` is compared for every input without the invalid tag, whose
  outputs are undefined (M: Check-node update). The harness writes G out from
  its definition (M: Check-node correction), and the random run checks it
  against the logarithm.
* ``hb_prior_conv`` is compared for every binary32 input. The reference uses
  the committed threshold table, which M: Prior conversion defines as its
  constant, but it compares exact values in units of 2^-150 rather than bit
  patterns and forms 1 - p by subtraction. The random run also checks the
  reference against ln((1 - p) / p) away from rounding ties.
* ``hb_ctab_check`` has no size parameter, so it is proved at full size: 36
  rows of four words, 720 table reads a pass. The read data is free on every
  read, and the harness proves that a pass reads every word of the shadow copy
  once and in order, so the words returned are the schedule. A check starts
  only while none runs, the copy numbers hold during it and the shadow copy is
  never the active copy of its class. Supporting invariants tie the
  reference's state to the check's registers, so they name its internal
  signals. They let the induction close at depth 2 instead of the 723 cycles
  of a pass, which also means the base case never reaches the end of a pass
  and a fault shows up as an induction failure. The graph comparison with the
  active copies (``check_differs``) is not proved.
* ``hb_ctab_read`` sees every request, reference mask, copy content and SRAM
  word free in every cycle. The harness builds the six flop words of each
  copy from the table word list (M: Code tables) and compares them, the
  SRAM word and the tag error two cycles after the request.
* ``hb_ing_code`` sees soft accepts at least three cycles apart with no
  confidence word in the two cycles after an accept, as the parser gives
  them (M: Code ring). The owner flags, epochs and class sizes are free in
  every cycle. One bit of one bank address, picked freely and held, stands
  for the nine banks, and every other bank bit reads as anything. The
  harness knows the tracked bit once the input has given its word since
  reset. Supporting invariants tie the tracked bit to the stage and to the
  pending write, so they name internal signals, and the induction closes at
  depth 2.
* ``hb_ing_parse`` is proved together with ``hb_ing_code``, which takes its
  confidence words. Beats, TDEST, TLAST, class sizes and input modes are
  free, and any check byte is allowed as a class size. The harness accepts a
  soft packet on its last beat when the parser reports no format error and a
  free bit allows it, which covers every decision of ``hb_ing``, and the
  accepted slot and the read port are free. The harness marks a stage word
  stale when a beat that is not a confidence beat falls in the packet's
  confidence range or on a data beat (the change of mutant m52), and clears
  the mark when a real confidence beat writes the word. Supporting
  invariants on the parser's packet state name its internal signals and let
  the induction close within the depth of 6. The proof does not cover the
  read side. The mutant rows of the parser are proved on the mutant by their
  own miter harness (see Mutants).
* ``hb_csr`` is proved whole, with its AXI4-Lite port and every other input
  free. The property is one the context manager relies on: a stream's
  disable pulse comes only in a cycle in which the stream reads disabled,
  because both registers change in the edge of the accepted write. A save
  stops on either term, so the pulse term never decides the stop alone.
* ``hb_sched_select`` follows the rules in ``dv/formal/hb_sched_rules.svh``,
  a file of its own so that it can follow a change of M: Dispatch. Classes
  are 0 to 2 (2 urgent, 1 eligible, 0 any other), and a stream has a debt
  (its deficit negated) only in class 0, as ``hb_sched`` drives them.

The times below are from ``time taskset -c 0,1 make formal JOBS=2``, which
took 243 s wall clock in all, Verilator builds included, on two cores of the
shared machine at a load average of about 15, so they are upper bounds. The
``hb_ctab_read`` rows were added later and come from
``dv/formal/run_formal.py --only ctab_read --jobs 2`` alone, at a load
average of about 25. The whole ``make formal`` has not been run again.
The ``hb_csr`` proof came later, and its times and its random run are from
``dv/formal/run_formal.py --only csr_enable`` and ``--only hb_csr_enable``
with one job at a load average of about 20. The other proofs were not run
again then. The ``hb_ing_parse`` proof and its random run came last, from
``dv/formal/run_formal.py --only ing_parse --jobs 2``, and the
``hb_ing_code`` proof and random run were repeated alone
(``--only ing_code``) after its owner check moved into a function shared
with the syndrome port. A whole ``make formal JOBS=2`` on that tree, not
pinned, then passed all 23 proofs and runs in 151 s wall clock.

.. list-table::
   :header-rows: 1
   :widths: 16 48 14 12 10

   * - Harness
     - Property
     - Depth
     - Engine
     - Result
   * - ``hb_fifo`` at depth 4
     - The count equals the reference count and never exceeds the depth, the
       empty and full flags follow it, a push into a full FIFO without a pop
       is dropped, a pop of an empty FIFO changes nothing, and the followed
       word leaves unchanged when every word ahead of it has left.
     - unbounded
     - abc pdr
     - proved, 7 s
   * - ``hb_fifo`` at depth 3
     - The same.
     - unbounded
     - abc pdr
     - proved, 4 s
   * - ``hb_cmt_arb``
     - At most one commit cycle in a cycle, a frame and header only in a
       commit cycle and for its lane, a commit cycle only for a lane that
       asked in that cycle and the one before, and every asking lane
       committed within five cycles.
     - unbounded
     - abc pdr
     - proved, 6 s
   * - ``hb_cmt_arb``
     - Cover: a lane waits five cycles, for each of the five lanes.
     - 12 cycles
     - smtbmc yices
     - all reached, 6 s
   * - ``hb_cnu_node``
     - A message loaded through both stages gives the reference's eight
       outputs (sign total, two minima, correction, offset, saturation and
       canonical form), the first stage holds without a load, and the
       output holds without a load.
     - k-induction, 4
     - smtbmc bitwuzla
     - proved, 122 s
   * - ``hb_prior_conv``
     - A result three cycles after every valid input and none otherwise,
       the invalid flag of the reference, and the reference's prior for
       every valid input.
     - k-induction, 6
     - smtbmc bitwuzla
     - proved, 25 s
   * - ``hb_ctab_check``
     - Reads in order (each word of the shadow copy, then the same word of
       the four active copies), done in the cycle after the last read
       returns and only then, every row checked before done, the range flag
       exact, the conflict flag exact when no field is out of range, the
       coverage flag exact when there is neither, a schedule with a bank
       conflict or a word not covered exactly once refused, and a good
       schedule taken.
     - k-induction, 2
     - smtbmc bitwuzla
     - proved, 138 s
   * - ``hb_sched_select``
     - A pick two cycles after any candidate and none otherwise, the pick's
       class, and no candidate of two cycles earlier ahead of the pick.
     - k-induction, 5
     - smtbmc bitwuzla
     - proved, 117 s
   * - ``hb_ctab_read``
     - A response two cycles after every request and none otherwise, a
       tag error with zero data for a copy the stream does not reference,
       the SRAM word for words 0 to 143, the reference's CLS0 to CLS2 and
       SOFT0 to SOFT2 for words 144 to 149 and zero above, and an SRAM read
       exactly for a referenced schedule word.
     - k-induction, 6
     - smtbmc bitwuzla
     - proved, 19 s
   * - ``hb_ing_code``
     - An answer exactly ``HB_CODE_RD_LAT`` cycles after every taken request
       and none otherwise, a tag error exactly when the owner check failed at
       the request with all data zero, no read beside a bank write, a request
       refused only in the cycle after an accept, a cleared bit for a missing
       round or unused word, and the input's bit of the last accepted packet
       for the slot otherwise.
     - k-induction, 6
     - smtbmc yices
     - proved, 15 s (run alone)
   * - ``hb_ing_parse`` with ``hb_ing_code``
     - The code stage changes only after a confidence beat, the word of
       every confidence beat lies below the packet's check count, and the
       bank write of an accepted soft packet carries no stage word below its
       check count that a beat added by m52 left stale.
     - k-induction, 6
     - smtbmc yices
     - proved, 4 s (run alone)
   * - ``hb_csr``
     - No stream's disable pulse while the stream reads enabled.
     - unbounded
     - abc pdr
     - proved, 7 s
   * - ``hb_csr``
     - Cover: a disable pulse, for each of the sixteen streams.
     - 12 cycles
     - smtbmc yices
     - all reached, 24 s

The random runs in the same ``make formal`` all passed.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Testbench
     - Stimulus
     - Result
   * - ``hb_fifo_fv_tb``
     - Both depths, push and pop rates that drift every 1,000 cycles,
       200,000 cycles.
     - 12,440 and 12,921 followed words out
   * - ``hb_cmt_arb_fv_tb``
     - Lanes that ask at a rate drawn every 500 cycles, 200,000 cycles.
     - 180,393 commit cycles, longest wait 5
   * - ``hb_cnu_node_fv_tb``
     - Messages with many small magnitudes and every tag, random loads,
       200,000 cycles, and G against its definition.
     - 140,737 updates compared
   * - ``hb_prior_conv_fv_tb``
     - Probabilities below and above one half, thresholds and their mirrors
       with their neighbours, special values and random words, 40,000
       cycles.
     - 27,909 conversions, 31,874 checked against the logarithm
   * - ``hb_ctab_check_fv_tb``
     - Good schedules built at random, and ones with a bank conflict, a
       field out of range or a word covered twice planted, checked against
       the verdict they were built for, 80,000 cycles.
     - 83 passes (19 good, 13 conflict, 25 range, 26 repeat)
   * - ``hb_sched_select_fv_tb``
     - Sixteen candidates with narrow or wide deadline and debt spreads,
       so that ties are common, 100,000 cycles.
     - 99,998 picks, 33,509 in the lowest class
   * - ``hb_ctab_read_fv_tb``
     - Requests mostly to words 140 to 151, random masks and copy
       contents that change every few dozen cycles, and resets, 100,000
       cycles.
     - 14,175 schedule, 6,196 class and 6,267 soft reads, 35,086 tag errors
   * - ``hb_ing_code_fv_tb``
     - Packets of 1 to 9 code words on two streams, reads in three of four
       cycles with random owner flags, a wrong epoch in one read of 20, and
       class changes, 100,000 cycles.
     - 8,352 bank writes, 68,855 reads, 1,037 tracked bits checked
   * - ``hb_ing_parse_fv_tb``
     - Packets of random streams with idle cycles inside and between them,
       one in ten cut short, one in ten running on by 1 to 3 beats and one
       in ten by 16 to 22, random TDEST errors, and class sizes and input
       modes that change every 500 cycles on average, 100,000 cycles.
     - 7,416 packets, 1,818 soft accepts, 24,603 added beats on stage words,
       1,164 bank writes with a stale word above the check count
   * - ``hb_csr_enable_fv_tb``
     - Writes of 0 or 1 to the enable register of a random stream, now and
       then to another register of it, with refusals from random active
       streams and class commits, 100,000 cycles.
     - 16,746 writes, 3,518 enables, 3,510 disables

Mutants
-------

We check that the tests catch real faults by planting them.
``dv/mutants/mutants.tsv`` holds 48 one-line faults in the RTL, each with
the test that must catch it. Every row is a deliberate test bug, and it is
only ever applied to a copy of the tree.

``dv/mutants/draw.py`` draws the lines with ``shuf`` over every RTL file of
``rtl/hb_top.f``, with a fixed random source so that a draw can be
repeated. The column ``draw`` numbers the draw of each row. The first draw
took 30 lines. Eight of its rows lost their line in changes to the
scheduler, context manager and commit unit and left the table, and a second
draw (``draw.py --add 8``, column ``draw`` = 2) brought it back to 30. The
wide context path took two more lines away, and a third draw
(``draw.py --add 4``) took four lines over the changed code before any of
its rows had run. A later change to the scheduler removed the line of that draw's m42,
and a fourth draw (``draw.py --add 1``) took one line over the new
scheduler code before the row had run. That row carries the free id m42.

The deadline guard moved the lines of m37, m38, m40 and m42 and removed
none, so every row stayed. A fifth draw
(``draw.py --add 8 --units sched,ctx,cmt,csr``) then took eight lines,
m43 to m50, over the four units that the guard changed (scheduler, context
manager, commit unit and register file). Four of them are control logic.

A sixth draw took m51 to m58 over the lines that the soft syndrome input
added or changed, with at most two rows a unit::

    draw.py --add 8 --cap 2 --since d77c558 \
        --files rtl/top/hb_csr.v,rtl/ctab/hb_ctab_soft.v,rtl/ctab/hb_ctab_read.v,\
    rtl/top/hb_ing_code.v,rtl/top/hb_ing_parse.v,rtl/top/hb_ctx_codes.v,\
    rtl/top/hb_ctx_ports.v,rtl/eng/hb_vnu_soft.v,rtl/eng/hb_vnu.v,rtl/eng/hb_eng.v

The revision is the tree just before the soft input. The eight rows fell
on the context manager, ingest, engine and code tables, two each, so the
register file and the variable nodes have no row in this draw.

A draw takes at most three lines from a unit and keeps the table at half
control logic. ``--units`` limits a draw to the files of the named units,
``--files`` to the named files, and ``--since REV`` to the lines that are
new or changed since a git revision. ``--cap N`` lowers the three lines a
unit to N.
The first four draws counted the three lines over the whole table rather
than within the draw, and that count would have left a single line for the
fifth draw's four units. A draw leaves reset branches out because they
mostly clear registers that are written before use. A line counts as
control logic when one of its names contains a word such as ``state``,
``valid``, ``ready``, ``count``, ``stop`` or ``leg``. The fault of each
line is picked from a fixed list of operators:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Operator
     - Change
   * - ``invert_condition``
     - ``if (c)`` becomes ``if (!(c))``
   * - ``drop_negation``
     - a unary ``!`` or ``~`` is removed
   * - ``swap_operands``
     - the operands of ``-``, ``<``, ``>``, ``<=``, ``>=``, ``<<`` or ``>>``
       change places
   * - ``off_by_one``
     - a sized constant moves by one, or a named constant ``N`` becomes
       ``(N + 1)``
   * - ``drop_term``
     - an operand of ``&&``, ``||``, ``&``, ``|``, ``^``, ``+`` or ``-`` is
       removed with its operator
   * - ``swap_and_or``
     - ``&&`` and ``||``, or ``&`` and ``|``, are exchanged
   * - ``relational``
     - ``==`` and ``!=``, ``<`` and ``<=``, or ``>`` and ``>=`` are
       exchanged
   * - ``plus_minus``
     - ``+`` and ``-`` are exchanged
   * - ``stuck_enable``
     - an enable, valid, start or similar signal is tied to ``1'b0`` or
       ``1'b1``

Constants inside bit selects and replication counts are never changed,
so that a fault does not change a width.

The table is kept as written. A row leaves it only when its mutant does
not build or its line is gone from the RTL, and a later draw
(``draw.py --add N``) appends rows without touching the existing ones.
A surviving mutant needs a test that kills it or a proof, run on the
mutant itself, that it is equivalent to the tree. Such a row names the
module for eqy (``eqy hb_emem_rdnet: <reason>``), and ``make mutants``
then runs eqy on the tree against the mutant copy, with one partition per
module, instead of the test. eqy compares a module with its inputs free,
so it cannot show a fault that only the unit driving those inputs hides.
Such a row names a miter harness of ``dv/formal`` instead
(``sby ctx_save_miter: <reason>`` for ``hb_ctx_save_miter_fv.sv``).

A miter harness instantiates the tree's module as the gold side and the
mutant's as the gate side, under the name ``<module>_gate``. Both sides
take the same inputs, from the units that constrain them or from free
inputs, and the harness asserts that every output agrees. ``make mutants``
writes the mutant's file under the gate name into the copy, reads it with
every RTL file of the tree, and proves the harness with sby (k-induction of
depth 4, smtbmc with yices). Registers without a reset start at zero on
both sides, since two different power-up contents would tell the sides
apart at once. The supporting invariants hold the registers of the two
sides equal, except the code stage, so a fault that changes a register
fails the proof even where no output shows it.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Harness
     - Sides
     - Environment
   * - ``hb_ctx_save_miter_fv``
     - ``hb_ctx_save``
     - ``hb_csr`` whole, with its AXI4-Lite port free, drives the enables,
       disable pulses and epochs. Every other input is free.
   * - ``hb_ing_parse_miter_fv``
     - ``hb_ing_parse``, each with its own ``hb_ing_code``
     - Beats, class sizes and input modes are free. A soft packet is
       accepted on its last beat without a format error when a free bit
       allows it, and its check count is not zero. One tracked bit of one
       bank address stands for the code ring banks of each side. A read of
       the tracked slot that passes the owner check finds the slot written
       since the reset, and the stream still at the check count of that
       packet. The answer's data is compared only when it is valid.

The read rule of ``hb_ing_parse_miter_fv`` is assumed, not proved. It holds
because the register file refuses a ``CLASS`` write to another graph and
the code tables refuse a commit that changes the graph while an enabled
stream selects the class, and an enable clears the stream's ring (Streams
and Committing a class in the interface specification).

A row that is neither killed nor proved on the mutant counts as a waiver,
whether its ``resolution`` says ``waived: <reason>`` or the row is listed
as a known survivor (see below). At most two rows may be waived, and
``make mutants`` fails when more are, unless the overrun is listed as
``mutant_waivers`` in ``dv/tests/known_issues.txt``.

``make mutants`` copies ``rtl``, the testbench folders and the Makefile
for each row, applies the row's change to its line and builds the
testbench of its test. Rows in the engine units (``hb_cnu``, ``hb_vnu``,
``hb_emem``, ``hb_relay``, ``hb_eng``) run on the engine testbench, so
they do not wait for the top level. The test runs with the same seed as in
``make test``. The verdicts are:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Verdict
     - Meaning
   * - killed
     - The testbench printed a failure (a mismatch or its cycle watchdog),
       an assertion failed, the GF(2) check of the received frames failed,
       or the sharing check of a sharing run printed a failure (the rule
       replay, the frames, the counters, the shares or the rings).
   * - survived
     - Every verdict of the test passed.
   * - equivalent
     - eqy or the row's miter harness proved the mutant equivalent to the
       tree.
   * - unproved
     - The proof failed, timed out or gave no verdict.
   * - no build, line gone
     - The row has to leave the table.
   * - time-out, error
     - The run hit its wall-clock limit or stopped without a verdict. This
       is not a kill.

A killed or equivalent mutant or a waived survivor passes, and an
unproved row fails. A survivor that no test kills yet is listed in
``dv/tests/known_issues.txt`` under the test name ``mutant_<id>`` (for example ``mutant_m31``) with its
reason, and ``make mutants`` reports it as KNOWN without failing, as
``make test`` does for its own known issues. A survivor that is not listed
fails. A unit's rows run once every test that its rows name has passed in
the last ``make test``. Until then they fail as not run, because a check
that cannot run is never a pass.

A test that already fails on the unchanged tree cannot judge a row, since
its failure would read as a kill of every fault. On the tree with the
deadline guard, ``top_overload`` and ``top_save_beside_restore`` stop on the
load-time assertion, ``top_truncate_waiting`` and
``top_truncate_preempted`` differ from the model, and the rule replay of
``top_latest_start``, ``top_weights`` and ``top_guard_waiting`` disagrees
with the scheduler. m40, m49 and m50 named ``top_overload``, and m46 and
m47 named ``top_truncate_waiting`` and ``top_save_beside_restore``, so they
were pointed at tests that pass on that tree before they ran. A row that
survived its test was then pointed at a test that reaches its line, as the
verdicts below show. m44 and m46 name ``top_guard_waiting``, whose
testbench verdicts pass although its replay does not, so their kills were
read from the testbench's own failure lines (missing frames). m39 and m41
still name ``top_save_beside_restore``, so the context manager's rows fail
as not run in ``make mutants`` until that test passes again.

The rows of the fifth draw and the four rows whose lines the guard moved
were run on copies of the tree with the guard, two to four copies at a time
on a loaded machine:

.. list-table::
   :header-rows: 1
   :widths: 8 10 30 22 30

   * - Row
     - Unit
     - Fault
     - Test
     - Verdict
   * - m37
     - sched
     - period of a new window tied to 1
     - ``top_one_stream_144``
     - killed, frames differ from the model
   * - m38
     - top
     - ready delay line fed with 0
     - ``top_one_stream_144``
     - killed by the AXI4-Lite read assertion
   * - m40
     - sched
     - waiting count of the stop pick subtracts
     - ``top_stop_lands_first``
     - killed, one decision differs from the rules
   * - m42
     - sched
     - stop-sent flag set at release
     - ``top_one_stream_144``
     - survived, waived as before
   * - m43
     - csr
     - enable request ignores the written bit
     - ``top_registers``
     - survived the test as it was, killed once it writes a zero to the disabled stream
   * - m44
     - cmt
     - context lane takes a window not offered
     - ``top_guard_waiting``
     - survived ``top_one_stream_144``, killed by ``top_guard_waiting`` (two frames missing)
   * - m45
     - ctx
     - the syndrome port's first client (the ring reads of a commit without
       an engine) is granted only beside a load's request
     - ``top_guard_waiting``
     - survived ``top_one_stream_144`` and ``top_four_loads``, which run no
       such commit, killed by ``top_guard_waiting`` (the context checker's
       engine-less commit bound, since the fold's reads wait with no load
       beside them)
   * - m46
     - sched
     - truncation offer leads to an unused head state
     - ``top_guard_waiting``
     - killed, one frame missing
   * - m47
     - ctx
     - marginal rows of a restore taken as decision rows
     - ``top_preempt_resume``
     - killed by the load-time assertion
   * - m48
     - ctx
     - a save ignores the disable pulse
     - ``top_disable_in_save``
     - survived, proved equivalent on the mutant by
       ``hb_ctx_save_miter_fv``
   * - m49
     - sched
     - over-share streams in the within-share class
     - ``top_preempt_resume``
     - survived ``top_stop_lands_first``, killed by ``top_preempt_resume`` (dispatch-order assertion)
   * - m50
     - sched
     - stop pick never finds a candidate
     - ``top_stop_lands_first``
     - killed, one decision differs from the rules

m45 was run again alone afterwards
(``dv/mutants/run_mutants.py --all --only m45,m48``), and the table above
gives its verdict. m45 had been described as an arbiter that offers a
request every cycle, but the faulty line is the grant of the first client,
the ring reads of a commit without an engine, which the fault leaves
waiting until a load also asks. ``top_guard_waiting`` commits a window that
never ran while all four engines run, so its reads wait and the context
checker's bound of 59 cycles for the fold fails. The fault makes no read
for a client that did not ask, so no check of that kind was added for it.

No test can kill m48. The register file clears a stream's enable in the
edge that raises its disable pulse, so the pulse never comes while the
stream reads enabled, and the dropped term never decides the stop alone.
``run_mutants.py --all --only m48`` proved ``hb_ctx_save_miter_fv`` on
the mutant in 218 s at a load average of about 20, with
``top_disable_in_save`` passing on the tree.

The sixth draw's rows name soft tests. They were run on the tree with the
soft input and its test fixes, with ``run_mutants.py --all --only
m51,...,m58`` after a run of the soft tests alone (38 passed, none failed),
two copies at a time on a loaded machine. ``--all`` was needed because that
run did not hold the other tests that the four units' older rows name.

.. list-table::
   :header-rows: 1
   :widths: 8 10 30 22 30

   * - Row
     - Unit
     - Fault
     - Test
     - Verdict
   * - m51
     - ctx
     - code ring slot of a load read one round off
     - ``top_soft_mixed``
     - killed, three frames of stream 0 missing
   * - m52
     - ing
     - every data beat taken as a confidence beat
     - ``top_soft_packets``
     - survived, proved equivalent on the mutant by
       ``hb_ing_parse_miter_fv``
   * - m53
     - eng
     - code rows refused while the engine is stopped
     - ``eng_soft``
     - survived the test as it was, killed once the testbench checks the window run between the save and the restore against the model (200 iterations, expected 8)
   * - m54
     - ing
     - confidence word past the check count unmasked
     - ``top_soft_packets``
     - survived, proved equivalent on the mutant by
       ``hb_ing_parse_miter_fv``
   * - m55
     - eng
     - last soft prior word of a load not taken
     - ``eng_soft``
     - killed, marginals differ from the model in ``eng_soft_288_readout``,
       also after the row was moved (see below)
   * - m56
     - ctx
     - code rows taken from the hold buffer when it is empty
     - ``top_soft_preempt_resume``
     - killed by the load checker (code rows written once)
   * - m57
     - ctab
     - soft prior write enable inverted
     - ``top_soft_registers``
     - killed, a SOFT_PRIOR read differs from the model
   * - m58
     - ctab
     - class words of an engine load taken from the SRAM
     - ``top_soft_mixed``
     - killed by the code-table checker (soft prior word data)

The run printed 6 of 8 run mutants killed, 2 known survivors (m52 and
m54) and 0 problems, with each row's test running in 3 to 44 s after its
build.

m52 and m54 are not seen by any test because the parser's change lands only
in words that the code ring never passes on. With m52 the syndrome beats,
the idle cycles before a confidence beat and the beats past a packet's
length also write the code stage. A syndrome beat falls on a word numbered
12 or above, outside the nine banks, an idle cycle writes the word that the
next beat writes again, and the extra words of a packet that ends early or
runs on stay in the stage only above the check count of the next accepted
packet, which the read clears. The all-ones mask of m54 is only chosen on a
beat that is not a confidence beat, and the stage ignores the parser's word
then. eqy on ``hb_ing``, tried for m54, failed because it compares the
parser's internal mask as a matched net. Both rows name
``hb_ing_parse_miter_fv``, whose read rule is assumed (see above).
``run_mutants.py --all --only m52`` and ``--only m54``, each after a run of
``top_soft_packets`` alone, proved it on each mutant in 34 s and 32 s.

The three loops that write SOFT0 to SOFT2 in ``hb_eng`` were later folded
into one loop over the sixteen entries, keyed by the word address, which
removed m55's line. m55 was moved to the case item that now takes the three
words, where ``HB_EA_SOFT2`` becomes ``(HB_EA_SOFT2 + 1)``. The last word of
a load is then lost as with the old fault, because no load writes the
address above SOFT2. ``run_mutants.py --all --only m52,m54,m55``, after a
run of ``eng_soft`` alone, printed m55 killed (marginals differ from the
model in ``eng_soft_288_readout``, 1,432 mismatches).

A top-level mutant copy rebuilds in one to three minutes on a loaded
machine, because the testbench builds use ccache and every unit that is
instantiated once is kept out of line (``dv/tb/hb_sim.vlt``). A change in
such a unit then alters only that unit's C++ files. Verilator's DFG
optimizer would undo this, since it numbers its temporaries across the
whole design and a fault that adds or removes one renumbers every unit. The
mutant copies are therefore built with ``-fno-dfg`` (``SIM_EXTRA``), from a
base copy of the unchanged tree that ``make mutants`` builds first to fill
the cache. ``make test`` keeps the optimizer, which makes the top-level
simulation about 40% faster. Verilator's hierarchical blocks would cut the
rebuild further, but the top-level
testbench reads engine signals and writes the V2C RAM through the hierarchy,
and the unit checkers bind to internal signals with ``.*``. Neither works
across a hierarchical block boundary.

Long runs
---------

``make perf`` measures the deadline, fairness and accuracy targets on the
RTL, one target per run (``make perf-overload``,
``make perf-overload-quiet``, ``make perf-fairness``,
``make perf-accuracy`` and ``make perf-accuracy-soft``). A run that does
not exist yet stands in the known-issues list. The deadline and fairness runs use the scenarios and
checks of ``top_overload`` and ``top_fairness`` at full length
(``dv/tests/cases/perf_*.json``).

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Run
     - Set-up
     - Pass criterion
   * - deadline run
     - One stream is fed never-converging windows that run to the cap while
       the other 15 streams run at nominal load, for 2,000 windows
       (125 per stream).
     - No window of the other 15 streams misses its deadline.
   * - deadline comparison run
     - The deadline run's traffic, seeds and streams, with the overloaded
       stream noiseless, so that each of its windows converges in the
       initial pass (``perf_overload_quiet.json``). Its frames are checked
       against the model cut where they ended, as in the deadline run.
     - A diagnosis of the deadline run. The nominal misses of both runs are
       listed window by window (iterations done, truncated or late), and
       ``perf_overload_added`` fails for every miss of the deadline run
       that this run has not, since the overloaded stream adds it. It also
       fails when the deadline run's frames are missing, older than the
       testbench build, or hold another number of nominal frames.
   * - fairness run
     - Saturated streams with weights 1, 2, 4 and 8, shares measured in
       every 80,000-cycle interval, 2,000 windows (24 intervals).
     - Each stream's share of executed iterations stays within 3% of its
       weighted share. The deviation in percentage points is printed as
       well (review entries 4 and 18).
   * - accuracy run
     - 2,000 windows of the 144-qubit code at 0.5% data and measurement
       error, decoded by the design and by the floating-point sum-product
       model on the same noise. The windows come as 200 streams of 10
       windows, each stream closed by four noiseless rounds so that its
       last window commits all 8 rounds. Every window runs on the engine
       testbench and is checked bit-exact against the model. A stream is a
       logical failure when its residual error, built from the committed
       words read out of the engine, has a syndrome or flips one of the
       logical operators that galois computes.
     - The design's logical failures are within 20% of the floating-point
       count, or within 5, whichever is larger.
   * - soft accuracy run
     - The same 2,000 windows in 200 streams on soft input, at 3% data
       error and a readout separation of 3.76 sigma (3.0% of the
       measurements read wrong), so that both decoders fail often enough to
       be compared. The design decodes soft windows with the host table of
       the readout, and the floating-point model decodes the same rounds
       with the exact readout LLRs. The failures of the bit-exact and the
       floating-point model on hard input from the same noise are printed
       beside them.
     - The design's logical failures are within 20% of the floating-point
       count, or within 5, whichever is larger.

The deadline run and its comparison run are made one after the other on
the same build (``make perf-overload``, then ``make perf-overload-quiet``).
On the final RTL of this tree the overloaded stream adds one miss. Stream 4
window 88 is truncated after 199 of its 200 iterations with stream 0
overloaded and finishes all 200 in time with stream 0 quiet. The other
four misses of the deadline run (stream 5 window 37, 7 window 71, 13 window
102 and 14 window 56) are misses of both runs, and the comparison run also
truncates stream 4 window 41. The model's comparison below has the same
four in both runs and the same extra miss of stream 4 window 41, but not
the miss of stream 4 window 88.

Quantum study
~~~~~~~~~~~~~

The quantum was chosen on the scheduler's timing model
(``dv/model/hb_sched_study.py``), which runs the rules of the
specification over the engines, the context banks and the commit unit. The
model charges 70 cycles an iteration, 42 an initial pass, a load of 37
cycles, a save of 80 and a restore of 91 alone. Saves and restores that
share the banks are slowed as the context manager measured them, and a new
window loaded beside a save starts the cycle after the release. The
restore figure is the one set in the model (``Costs`` in
``dv/model/hb_sched_model.py``), 8 cycles more than the restore alone
measured on this design (*Humpback-BP microarchitecture*, Cycle counts).
The study takes the fairness run's 2,000 windows in a few minutes
(``python3 dv/model/hb_sched_study.py dv/tests/cases/perf_fairness.json
--quanta 1,2,4,8``). The table gives the worst deviation from the stream's
own weighted share in any of the 24 intervals, at each weight, against the
engine time spent on saves and restores.

.. list-table::
   :header-rows: 1

   * - Quantum
     - Weight 1
     - Weight 2
     - Weight 4
     - Weight 8
     - Worst whole-run deviation
     - Engine time on saves and restores
     - Engine time idle beside a dispatchable window
   * - 1
     - +26.2%
     - +17.1%
     - +7.3%
     - -4.0%
     - +0.9%
     - 13.4%
     - 0.00%
   * - 2
     - +23.4%
     - +15.6%
     - +8.2%
     - -6.2%
     - +0.3%
     - 10.2%
     - 0.00%
   * - 4
     - +17.7%
     - +17.3%
     - +11.8%
     - -9.1%
     - +0.3%
     - 6.0%
     - 0.00%
   * - 8
     - +23.8%
     - +24.0%
     - -32.9%
     - +9.1%
     - +0.3%
     - 2.8%
     - 0.00%

The figures were measured on the model of the present tree, which has the
deadline guard with its dispatch limit three cycles behind the ranks, both
top-up conditions of the specification (Deficit and balance), the commit
lane and the load abort on ranks three cycles old, a head urgent four
cycles after it starts to wait, the linger of 256 cycles past the deadline
of a truncated window, and the ingest's port. In the model the readout
sends every stream's round at once, lowest stream first, in packets of four
beats, and each beat waits behind up to three ring reads of the loads,
restores and folds in progress (24 reads for a load or restore, 12 for a
fold), so the ready times move from window to window as they do in the RTL
(``--planned-ready`` turns the port off). No quantum meets 3% at any weight
in every interval. The whole-run shares are
within 0.9% at every quantum, so the deviations come from how the
iterations fall into intervals, not from a bias. Against Q = 2, Q = 1 has a
smaller worst deviation at weights 4 and 8 and a larger one at weights 1
and 2, with 13.4% of the engine time on saves and restores instead of
10.2%, Q = 4 has a smaller one at weight 1 only, and Q = 8 has larger ones
at every weight. The floor that legs of 8 put under the deviation at each
weight, and the swing of one leg and one quantum above it, are derived in
the specification (Verification reading of the targets).

We took the quantum of 2 from an earlier run of this study, made before the
deadline guard and with the first top-up condition only, in which Q = 2 was
better than Q = 1 at weights 2 and 4, slightly worse at weight 8 and about
ten points worse at weight 1, and spent four points less engine time on
saves and restores. The quantum has not been changed after the rerun above.

The same model gives the deadline run with one stream at its cap
(``python3 dv/model/hb_sched_study.py dv/tests/cases/perf_overload.json``).
With the rules of the specification, both top-up conditions, the ingest's
port and the 256-cycle linger included, 4 of the 1,875 nominal windows miss
their deadline (stream 5 window 37, 7 window 71, 13 window 102 and 14
window 56, each truncated on its engine), the same 4 as with a linger of 4
cycles. Each of them needs the cap of 200 and becomes ready in a burst of
fifteen windows, behind enough others that it is dispatched 842 to 3,084
cycles after its ready time (slack at the cap is about 850). With ``--compare`` the same 4 windows miss
also when the overloaded stream's windows end at once, and that second run
truncates stream 4 window 41 as well, so the overloaded stream adds no miss
on the model. With the earlier scheduler rules and context path, the model
gave the same 8 late windows as the RTL run of that design.

Fairness trace
~~~~~~~~~~~~~~

``dv/model/hb_fair_trace.py`` runs the fairness run on the same timing model
and follows every stream through every interval. It is run by hand, like the
quantum study, and takes a few minutes
(``python3 dv/model/hb_fair_trace.py dv/tests/cases/perf_fairness.json``).
It prints the worst deviation at each weight, the deficit range, the credit,
the stops, the truncations and how the top-ups fell (alone or in runs of
consecutive cycles, and with how many streams active), and one row for every
stream interval beyond the tolerance with the deficit at both boundaries and
the tallies below.
``--table`` prints every row, and ``--watch <stream>:<interval>`` lists the
dispatches, stops, legs begun over share and truncations of one stream in
that interval.

Every iteration is sorted by the stream's D just before it and by how its
leg began:

.. list-table::
   :header-rows: 1

   * - Kind
     - Iteration
   * - ``within``
     - D > 0
   * - ``leg_rest``
     - D <= 0, in a leg begun with D > 0
   * - ``held_unasked``
     - D <= 0, in a leg begun at a leg boundary with D <= 0 while no window
       of the first two classes waited
   * - ``held_elsewhere``
     - as ``held_unasked``, but windows of the first two classes waited and
       were left to other engines
   * - ``dispatched_over``
     - D <= 0, in a leg begun at a dispatch or resume with D <= 0 (the
       third class)

Each cycle in which a stream's head is neither loading, running nor being
saved counts as ``in_debt`` when D <= 0, ``blocked`` when the head cannot be
dispatched (committing, past its dispatch limit or just made the head),
``waiting_release`` when it is preempted and no engine is idle while one is
being saved, and ``waiting_new`` or ``waiting_preempted`` otherwise. The
credit a stream receives, the part of it received while its head was
blocked, the credit cut because the stream was not backlogged and the
hand-overs at which it was cut, the stops, the resumes with their wait, the
truncations by kind and the new windows loaded beside a save while the
stream's eligible preempted window waited are counted per interval as well.
Every window committed without ever reaching an engine is listed with the
credit cut at its hand-over, its stream's D when it was announced and when
it was committed, and the cycles in which it could have been dispatched
within and over its share, and the trace sums these by weight.
``--trunc-linger`` and ``--planned-ready`` run the trace, or the quantum
study, with another linger after a truncated window or without the ingest's
port, and ``--eligible-by-credit`` with the second class ranked by D / w,
an order that was measured and not taken (Shares under saturation).
``hb_sched_study.py --owed-rule leg`` or ``--owed-rule none`` runs the study
with the share protection lifted by any waiting stream owed a leg, or by
none, beside the rule's heavier stream owed a leg (Preemption).

A stream is served its credit less any cut plus the fall of its D over the
interval, and it is due w / W of the same sum over all streams. The trace
prints each deviation as a deficit term (the stream's own fall of D less
w / W of all falls) and a credit term (the same for the credit kept), which
is zero while every stream is backlogged throughout. The self-tests in
``dv/model/test_fair_trace.py`` run the first 14 windows of every stream and
check that every iteration is sorted once, that each stream is served its
credit less the cut plus the fall of its D, that the two terms add up to
the deviation and that the windows listed as never dispatched are those
committed with their events folded. The first 6 windows with a linger of
4 cycles must show hand-overs with a cut, and a window announced after a cut
must start with at most the quantum that a stream back from idle gets.
