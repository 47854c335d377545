Design review
=============

Each entry below is a case that broke an earlier version of the design,
with the fix that the microarchitecture, the interface and the RTL carry and
the test or run that shows it. Entries 1 to 18 come from a review of the
design against the requirements. Entries 19 to 24 come from the same kind of
review of the sharing design (deficit, latest start, preemption, context
memory, truncation and the parallel commit). Entries 25 to 30 come from a
review of the scheduler and the context path against measured isolation and
fairness figures that missed their targets, and entries 31 to 38 from a
review of the scheduler's specification against the requirements alone.
Entries 39 to 43 come from a review of the deadline guard. Release 1.0
asked for a truncation only at the deadline itself, so the deadline run
still committed 5 of 1,875 nominal windows 73 to 133 cycles late. Entry 45
comes from the part of the same review on soft syndrome input, and entry 46
from a trace of the share deviations of the fairness run. Entries 47 to
51 were seen in top-level runs after release 1.0: engines left idle
beside a train of announced windows, a halt the scheduler never saw, a
leg charged one cycle short, and two bound checkers that fired on legal
input. Entry 52 comes from the scheduler's layout, entry 53 from the
commit lane bursts of the deadline guard's tests, entry 54 from a
top-level run of a burst of windows within their shares, entry 55 from the
lane bursts and the timing model, entry 56 from a checker that fired in a
top-level run, entry 57 from the scheduler's layout, entries 58 and 59 from
top-level runs of a disable beside a save and of an equal-weight burst, and
entry 60 from the scheduler's layout again.

A test marked *pending* does not exist yet and is listed in the Known issues
section of the project overview, *Humpback-BP*.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - One parity accumulator: a leg that ends by length is followed by the
       next leg's initial pass, so the accumulator is either polluted by the
       next decision or reset unread. The same happens at the cap and before
       a context save.
     - serious
     - Two parity accumulators and two scratch decision regions used by
       alternate passes, each pass scanned during the next phase, a final
       scan at a window end and before a save, best regions changed by
       pointer.
     - engine cases ``eng_cap_solution`` (solution on the last iteration
       before the cap), ``eng_save_leg_end_solution`` (solution on the last
       iteration of the leg where a stop lands, saved, restored and resumed)
       and ``eng_save_unconverged_leg``
   * - 2
     - Five equal-weight streams, four never-converging windows at the start
       of 64-iteration legs: a within-share window needing 170 iterations
       waits about 5,200 cycles and ends near cycle 17,700.
     - serious
     - Preempt the over-share engine whose leg boundary comes first. Leg
       length 8 to 64. "Within share" is defined with the worst preemption
       wait.
     - ``top_latest_start`` (every window within its share on time) and
       the stop-rule replay of ``top_overload`` and ``top_fairness``
   * - 3
     - Leg initial passes were not counted: with legs of 6 a 200-iteration
       window needs about 16,044 cycles on a free engine.
     - serious
     - Leg length at least 8 and the window budget stated. The schedule
       reload was skipped when the engine held the copy, and the engines'
       schedule cache removes schedule loads altogether (see the class
       banking entry).
     - engine case ``eng_budget_cap200`` (cycles from start to done at cap
       200 with legs of 8)
   * - 4
     - Read as 3% of each stream's own share, the fairness target allows a
       weight-1 stream about 2 iterations of error per 80,000 cycles.
     - serious
     - A percentage-point reading accepts a starved stream (entry 18), so
       the target stays as written and the run reports both deviations.
     - ``top_fairness`` (three intervals) and ``make perf-fairness``
       (24 intervals), each printing both deviations per stream and interval
   * - 5
     - A low-weight stream's ring fills under saturation, rounds are dropped,
       and a silent restart of the stream corrupts the consumer's Pauli
       frame.
     - serious
     - Truncation at the deadline keeps rings within 12 rounds. A gap over 4
       or a stale sequence number halts the stream with an error until the
       host disables and re-enables it.
     - ``top_packet_errors`` (halt, log entry, interrupt), ``top_fairness``
       and ``top_overload`` (rings within 12 rounds under saturation and at
       the cap, no packet dropped) and ``make perf-overload``
   * - 6
     - A window preempted or held behind a full output buffer survives a
       disable and re-enable, then writes a stale carry, releases the new
       stream's ring rounds and emits a frame.
     - serious
     - Per-stream epoch in every tag, disable retires the window at once,
       enable refused until it is retired.
     - ``top_disable_midpacket``, ``top_disable_commit`` and
       ``top_disable_commit_end`` (disable around a packet and a commit),
       ``top_epoch_preempted`` (disable and enable while the window is
       preempted) and ``top_epoch_full_buffer`` (disable and enable while
       the old frame waits behind a full output bank)
   * - 7
     - A stream switched to a class of another graph decodes its overlapping
       window on the new graph. A commit that changes a graph does the same
       to waiting windows.
     - serious
     - A graph change of a class that an enabled stream selects is refused,
       and an enabled stream may switch only between classes of the same
       graph.
     - ``top_refused_graph``
   * - 8
     - The initial pass of a later leg stored the mixed prior as the
       marginal, so the first iteration applied gamma twice.
     - minor
     - A later leg's initial pass writes only V2C words.
     - engine case ``eng_negative_gamma`` (several legs, gamma down to -1)
   * - 9
     - A host write to seed, S, cap or the gamma table between a preemption
       and its resume changed the resumed run.
     - minor
     - Seed, S, cap and class copy latched at dispatch and saved in the
       context. The gamma table is part of the class copy.
     - ``top_preempt_resume`` (a new class copy committed and seed, S and cap
       written while a window is preempted)
   * - 10
     - One unused data port leaves 863 writers for 864 words, so every code
       with a degree-2 qubit was refused.
     - minor
     - An unused port reads zero and writes a pinned +infinity into its word.
     - engine case ``eng_deg2_basic``
   * - 11
     - One context port under saturation keeps engines idle about 19% of the
       time.
     - minor
     - Preemption only past one quantum, and a context memory of several
       banks. The banks were planned by stream and are now twelve banks
       interleaved by marginal lane, in which each stream owns the same 64
       words of every bank (entry 25).
     - ``top_fairness`` and ``make perf-fairness`` print engine idle time
       and the save and restore load of each context bank
   * - 12
     - The 1024x64 and 2048x64 macros give read data after 7.4 ns and
       9.1 ns at the slow corner.
     - minor
     - Every macro output is registered before further logic.
     - ``make synth``, 2.9 ns of setup slack from the 2048x64 macro output
       before placement
   * - 13
     - A preempted run is often late where the uninterrupted one is not, so
       whole-frame comparison fails a correct design.
     - minor
     - The late flag is a timing flag, left out of bit-identical comparisons.
     - The top-level scoreboard masks the late and truncated flags unless a
       scenario asks for them. The preemption and truncation tests compare
       both flags against the model and the late flag against a traced
       deadline.
   * - 14
     - An idle engine keeps a schedule of copy A while the host rewrites and
       commits copy A. A later window of that class is sent to the engine,
       the reload is skipped, and the window is decoded and checked on the
       old graph.
     - serious
     - Any host write into a copy, and any commit that makes it active,
       cleared every engine's held flag for that copy. With the engines'
       schedule cache the code tables keep one cached flag per copy, which a
       host write into the copy clears, and the commit of an uncached copy
       broadcasts its schedule into every engine before the copy becomes
       active.
     - top-level case ``top_stale_schedule``
   * - 15
     - A window that never reached an engine has no defined outcome at its
       deadline. Its rounds are never released, the ring fills and the stream
       loses synchronization.
     - serious
     - At the deadline such a window is committed without an engine: zero
       correction, late and unconverged flags, rounds released, events folded
       into the next carry.
     - ``top_truncate_waiting`` (frame, counters, log entry and the next
       window's frame with the folded carry)
   * - 16
     - Earliest-deadline order can start an in-share window too late behind
       other in-share windows (weight 8 against fifteen weight-1 streams).
     - serious
     - A window whose latest start has come is dispatched first, preempting
       an over-share engine at its leg boundary if needed.
     - ``top_latest_start`` (every window within its share finishes by its
       deadline). Urgent dispatch and its preemptions are checked against
       the rules in ``top_fairness``.
   * - 17
     - An unused data port whose word belongs to a real check XORs its
       variable's decision into that check's parity, so a degree-2 code
       rejects correct solutions.
     - serious
     - An unused port contributes nothing to the parity. Its word may belong
       to an empty slot of a real check.
     - engine case ``eng_deg2_basic`` (toric code, qubit degree 2)
   * - 18
     - Read as 3 percentage points, the fairness target passes a weight-1
       stream that gets no iterations at all.
     - serious
     - The target is 3% of each stream's own weighted share, as written. A
       weight that misses it is listed as a known issue.
     - ``top_fairness`` and ``make perf-fairness`` fail on 3% of the
       stream's own weighted share
   * - 19
     - Only one stop request at a time. Two urgent windows wait while four
       engines run over-share windows whose 64-iteration legs end within
       three cycles of each other. The first request stops one engine, the
       others pass their boundaries while it is outstanding, and the second
       urgent window commits about 4,600 cycles after its deadline.
     - serious
     - The scheduler keeps as many stop requests outstanding as there are
       dispatchable windows of the first two classes beyond the engines that
       are free, stopping or being saved, each on a different engine.
     - The scheduler trace replay in ``top_overload``, ``top_fairness`` and
       ``top_weights`` checks every stop against the rule. The two-urgent
       case itself has no directed test.
   * - 20
     - An urgent window cannot stop an engine whose stream still has credit.
       Four weight-8 windows with 64 credits start 64-iteration legs, their
       credit runs out exactly at the boundary, and the urgent window waits a
       whole second leg.
     - serious
     - For an urgent window, an engine is a stop candidate once its stream's
       deficit is no more than the iterations left in its current leg.
     - the scheduler trace replay (as entry 19), with no directed test
   * - 21
     - The latest-start constant of 5,500 cycles leaves out the blocking
       leg's initial pass, a restore already running on the load channel, a
       save slowed by a restore in the same bank and a final scan before
       done, so an urgent window with no competition is 31 cycles late.
     - serious
     - The constant was raised to 7,000 cycles (6,918 summed), which still
       allowed for a victim with legs of 64. Since only victims with legs
       of 8 are protected and the context path was rebuilt (entries 25, 31
       and 34), it is 930 cycles (``HB_SCHED_FIXED_COST``).
     - ``top_latest_start`` (every window within its share on time). The
       tight case with no slack has no directed test.
   * - 22
     - A never-dispatched window queued behind a head that waits for a full
       output bank is truncated and committed first. Its carry fold is then
       overwritten by the older window's carry, and the frames leave out of
       order.
     - serious
     - Only the head window is truncated, after its predecessor's commit
       cycle has written the carry.
     - ``top_truncate_waiting`` (fold and next frame). The full-bank case
       has no directed test.
   * - 23
     - A halted stream with a waiting window and credit left keeps the
       deficit top-up from ever happening, so every other stream stays over
       its share and no stop is requested again.
     - serious
     - Only active streams (dispatchable, loading, running or saving)
       decide the top-up, and a halted stream holds min(D, 0).
     - pending (no test halts a stream under saturation)
   * - 24
     - Read as a dispatch, a resume would take a class change made while
       its window was preempted, and would no longer match the
       uninterrupted run.
     - minor
     - A resume keeps the copy and parameters named by its saved WIN0 and
       WIN1. Class, seed, S and cap apply from the next new window.
     - ``top_preempt_resume`` (class commit and seed, S and cap writes while
       the window is preempted)
   * - 25
     - A cap-200 window with legs of 8 has 633 to 686 cycles of slack, and a
       victim stopped just after its leg starts costs 42 + 560 + 24 and a
       save, so with the 580-cycle save of the first context path such a
       window is late by 20 to 100 cycles.
     - serious
     - A wide engine context port and twelve lane-interleaved context banks
       (a save takes 80 cycles alone), engines that cache every copy's
       schedule so that a load takes 37 cycles, and a new window loaded
       beside the victim's save. The guarantee is stated per victim leg
       length, and legs of 64 are stated as unprotected.
     - ``top_stop_leg_start`` (a victim stopped right after its leg starts
       while a cap-200 window waits) and ``make perf-overload``, whose late
       windows all wait behind a same-phase burst (entry 32)
   * - 26
     - Banking the code tables by class puts both copies of a class in one
       single-port macro, and a restore on the old copy beside a new window
       on the new copy needs 294 serialized reads.
     - serious
     - No class banking. Each engine caches the schedules of all eight
       copies, filled by a broadcast when a written copy is committed, so a
       load reads only the three class words, which come from flops.
     - ``top_four_loads`` and ``top_restore_old_copy`` (load allowance
       asserted on every load of every test)
   * - 27
     - An engine-less commit could hold up a restore on the context banks
       for about 54 cycles, against the claim that it never delays a load.
     - minor
     - Restores and saves have priority over engine-less commits on the
       banks and the ring, and the remaining delay is stated.
     - ``top_ctxc_beside_restore`` (load allowance asserted)
   * - 28
     - Deficit round robin gives a nominal window that has run long the same
       debt as the hard stream, so the stop that lands first can hit a
       nominal window that needs the cap.
     - serious
     - A window that would miss its deadline if stopped is a candidate only
       when no other exists. Among the rest, ties of landing iteration go to
       the stream furthest over its weighted share by its balance over
       recent windows.
     - ``top_stop_lands_first``
   * - 29
     - Served in whole legs of 8 with a quantum of 8, a weight-1 stream due
       about 67 iterations in an interval gets 64 or 72.
     - serious
     - The target stays. The quantum (2) comes from a model study of
       deviation against context-switch time, and *Humpback-BP
       microarchitecture* derives the floor that whole legs put under the
       deviation.
     - ``top_fairness`` and ``make perf-fairness``, whose misses above the
       floor are listed as known issues
   * - 30
     - The fairness reading said a lighter weight must never get a smaller
       share than a heavier one, which every correct interval breaks.
     - minor
     - The reading is that a heavier weight never gets a smaller share than
       a lighter one in an interval.
     - the order check of ``top_fairness`` and ``make perf-fairness``
   * - 31
     - The hard stream's class runs legs of 64, which the interface allows.
       A nominal window that needs the cap arrives as the hard stream starts
       a leg, its stop lands 4,546 cycles later and the window ends about
       3,770 cycles past its deadline.
     - serious
     - Leg lengths stay 8 to 64. The deadline test of a stop candidate
       charges the longest leg that any engine runs, and windows are
       protected only from victims with legs of 8.
     - no test, listed in the known issues
   * - 32
     - All sixteen streams share one round period and phase, so sixteen
       windows become ready together. A nominal window of the third or
       fourth wave that needs the cap cannot finish by its deadline under
       any dispatch order.
     - serious
     - The target reading is unchanged. A window waiting behind other
       windows, rather than behind a stop, has no bound, and the deadline run
       has such bursts.
     - ``make perf-overload`` (its late windows, listed as a known issue)
   * - 33
     - A window is stopped only when its deficit is within the rest of its
       leg, so once stopped it is neither eligible nor urgent and comes back
       too late, although it would have been on time unstopped.
     - serious
     - A window whose stream's balance covers the rest of the window is
       stopped only for an urgent window, after every other candidate.
     - ``top_stop_covered`` (a covered window beside three that would miss
       their deadlines if stopped stays unstopped and on time) and
       ``top_stop_covered_urgent`` (an urgent window stops the covered
       window whose stop lands first and is on time).
   * - 34
     - The scheduler constants used the figures of the old context path. The
       latest-start constant was then 1,000 cycles, and with four saves
       contending the cost it covers exceeded that.
     - minor
     - Recomputed from a save of 197 cycles and a restore of 181 beside
       other bank clients, as measured at the time. These are not the
       arbitration bounds of 307 and 187 (*Humpback-BP microarchitecture*,
       Cycle counts). The result is a latest-start cost of 930 and a stop
       cost of 556 plus 70 cycles per iteration of the longest running leg.
     - ``top_stop_leg_start`` and the rule replay of every sharing test
   * - 35
     - The latest start counted floor(N / 8) + 1 initial passes, 26 for 200
       iterations.
     - minor
     - ceil(N / 8) initial passes.
     - the rule replay of every sharing test
   * - 36
     - A window truncated while it loads runs one pass and commits from the
       engine, so the events of its rounds 0 to 3 are not folded into the
       carry as for a window truncated one cycle earlier.
     - minor
     - Not changed. A window truncated while it loads is committed from its
       engine like a running one.
     - ``top_trunc_loading`` (frames against the engine path)
   * - 37
     - The fairness floor table excused misses at weights 2 to 8, whose due
       counts are whole numbers of legs.
     - minor
     - The floor is derived from the distance of the due count to a whole
       number of legs, and no miss is listed before it is measured.
     - ``make perf-fairness``
   * - 38
     - A weight written at a window boundary is sampled only at the next
       dispatch, so the wait before that dispatch is topped up at the old
       weight.
     - minor
     - The weight is also sampled at the commit of the stream's window.
     - ``top_weight_boundary`` and ``top_weight_running``
   * - 39
     - Late in a burst an urgent window asks a running window W to stop. W's
       leg ends 170 cycles before its deadline, ahead of its running
       truncation point. W stops 146 cycles before the deadline, its save
       meets another save and takes 112 cycles, and its commit from the
       context (53 cycles) ends 19 cycles after the deadline.
     - serious
     - A running window is a stop candidate only while its stop can land,
       scan, be saved at the save bound and be committed from its context
       at its rank by its deadline. A stop request that is still
       outstanding when that no longer holds turns into a truncation.
     - model self-tests ``StopCutoff``, the rule replay of every sharing
       test, and ``top_guard_stop_cutoff``
   * - 40
     - Commits without an engine had a fixed guard but the lowest priority
       on their one lane. A commit from a context beside a restore ended 34
       cycles late, a fold behind four loads 128 cycles late, and a
       preempted window of the overloaded stream held the lane while a
       nominal window due 30 cycles later ended 23 cycles late.
     - serious
     - Every such commit is requested at its own truncation point, and the
       points are spaced by one commit (66 cycles) in deadline order by the
       window's rank. The lane takes the earliest deadline past its point
       and goes ahead of loads, saves and restores on the banks and of loads
       and restores on the ring, while saves and restores share one round
       robin behind it. The load, save and restore bounds are restated with
       it ahead (206, 356 and 247 cycles). A new window still
       loading at its point is aborted in the load and joins the lane,
       which reverses entry 36, and a window past its dispatch limit is
       never given an engine.
     - model self-tests ``CommitLane``, ``TruncationPoints`` and
       ``DispatchLimit``, and ``top_guard_commit_restore``,
       ``top_guard_fold_loads``, ``top_guard_overload_pair``,
       ``top_guard_load_abort`` and ``top_guard_too_late``
   * - 41
     - A stream back from an idle spell has D = 0 and can ask for a stop
       only after the next top-up, up to about 182 cycles later. Its window
       that needs the cap then waits 905 to 937 cycles against 825 of slack
       and is truncated at iteration 198 or 199, while with the overloaded
       stream's windows ending at once the same window reaches 200, so the
       overloaded stream adds a miss.
     - serious
     - A stream that becomes backlogged with D = 0 gets its quantum in that
       cycle. A stream whose window was truncated stays backlogged until
       that window's deadline, because the guard commits the window before
       the stream's next window is ready. Without this the overloaded stream
       came back with D = 0 every window and took an engine first in each
       burst, and the heavy streams lost their credit. The isolation
       arithmetic is closed again with the save at its arbitration bound. It
       closes for saves of up to 156 cycles and misses by 200 cycles at the
       bound of 356, with legs charged 43 cycles (entry 49).
     - model self-tests ``QuantumAtOnce`` and ``Deficit``,
       ``top_guard_idle_cap`` and ``make perf-overload``. On the
       timing model the overloaded stream adds no miss.
   * - 42
     - Reading a deadline miss as a commit after the deadline cannot fail
       once the guard holds, because only backpressure then makes a frame
       late, and it passes a nominal window that is truncated short of its
       cap in a burst.
     - serious
     - A truncated nominal window counts as a miss, as ``MISSES`` already
       counts it. The late flag is set only for a commit after the
       deadline. The run with the overloaded stream's windows ending at once
       is a diagnosis, and misses that one-phase bursts cause alone are
       listed as a known issue with their count.
     - ``make perf-overload`` and ``top_overload`` (misses listed with
       their iterations), ``hb_sched_study.py --compare`` on the model, and
       ``top_late_backpressure``
   * - 43
     - A gap of four rounds gives one stream two ready windows with
       deadlines a few cycles apart. The second can be folded only after
       the first is committed, so it is committed from the ring after its
       deadline.
     - minor
     - While a stream holds a second ready window, every truncation point
       of its first window moves 66 cycles earlier and the stream counts
       twice in the other streams' ranks.
     - model self-test ``TruncationPoints`` and ``top_guard_gap_pair``
   * - 44
     - A preempted window's resume limit (521 cycles before its deadline)
       and its lane point (136 + 66 r) were separate tests. From rank 6 on
       the lane point comes first, so between the two the window was still
       a resume candidate and already due on the commit lane, and both
       offers could go out in one cycle.
     - serious
     - A window past its lane point is never a dispatch or resume
       candidate, and the scheduler checker asserts that no stream is
       offered an engine and the lane in the same cycle. A new head's rank
       is used only once it has been computed from the head's own deadline.
     - scheduler checker assertions ``a_offer_lane_apart`` and
       ``a_trunc_rank_settled`` in every top-level test, model self-test
       ``DispatchLimit``, and ``top_guard_saving``
   * - 45
     - A soft window's load also writes its 8 rounds of codes and its soft
       prior table. At 200 cycles, four soft loads started together would
       no longer hide the new window's load inside an 80-cycle save, and
       codes read through the syndrome SRAM's single port would slow every
       load beside the input.
     - serious
     - Codes have their own ring banks and read port, shared round robin
       by the four sequencers. A new window writes each code row as its
       answer returns, also beside a save, and a restore reads the codes
       again behind its context rows. A soft load takes 37 cycles alone,
       one loaded beside a save starts in the cycle after the save's
       release as a hard one does, four soft loads
       started together keep the bounds of hard ones (140 cycles, 206 with
       folds back to back), and a soft restore keeps 247. The load checker
       asserts the soft bounds on every soft window.
     - ``top_soft_load_beside_save`` (a soft load alone within a save
       alone, started 1 cycle after the release, which the design misses
       by one cycle) and ``top_soft_four_loads`` (four soft loads dispatched
       within 9 cycles, the scheduler's closest, beside input traffic)
   * - 46
     - In the fairness run a stream's next window is often announced more
       than 4 cycles after the deadline of its truncated last window,
       because ingest lets ring reads go ahead of input beats while the
       loads, restores and folds of a burst read the ring. The stream then
       left the backlog for a few cycles and its credit was cut, at every
       burst and mostly for the higher stream numbers. The streams that
       lost their credit waited in debt until their windows passed the
       dispatch limit, which is most of the share deviation of that run.
     - serious
     - After a truncated last window a stream stays backlogged until 256
       cycles after that window's deadline (``HB_SCHED_TRUNC_LINGER``),
       which covers a round landing 192 cycles late and its announcement.
       A stream that has no further window loses its credit 256 cycles
       after the deadline.
     - scheduler checker assertion ``a_linger_after_truncation`` in every
       top-level test, model self-test ``Deficit`` and
       ``top_guard_linger``
   * - 47
     - The dispatch offer waited while any stream had become a candidate or
       moved up a class in this cycle or the one before. Sixteen windows
       announced two cycles apart while every engine was idle held back
       every offer for the whole train, about 32 cycles, so the engines
       stayed idle past the decision latency of 8 cycles. The same happened
       after a phase in which every window of the sixteen streams was
       committed without an engine, and in bursts of windows within their
       share. A hold capped at a few cycles instead passes over a window
       that outranks the pick and breaks the earliest-deadline order.
     - serious
     - A stream that became a candidate or moved up a class in this cycle or
       the one before is compared with the pick on the keys the selection
       uses in the present cycle. The pick is offered while no such stream
       ranks above it, a lone one that does is offered in its place, and
       only two or more of them hold the offer until the selection has seen
       them.
     - scheduler checker assertions ``a_work_conserving`` and
       ``a_dispatch_order`` in every top-level test, model self-test
       ``OfferTrain``, ``top_offer_train``, ``top_offer_train_folded`` and
       ``top_offer_in_share`` and ``top_offer_train_descending``
   * - 48
     - A stream that loses synchronization is halted by the ingest alone.
       The scheduler never learns of it, so a running window runs to its
       cap and a waiting one is dispatched later, and both leave a frame
       that ``WINDOWS`` counts.
     - serious
     - The top level passes the ingest's ``SYNC_LOST`` report to the
       scheduler as a halt, and the context manager and the commit unit see
       a halted stream as disabled. A running window ends at its next
       iteration boundary, a waiting one is never dispatched, and no window
       of a halted stream leaves a frame.
     - top-level checker assertion ``a_no_frame_halted`` in every top-level
       test, ``top_halt_running`` and ``top_halt_waiting``
   * - 49
     - A later leg's initial pass starts one cycle after the marginal swap of
       the leg's last pass, so it ends 43 cycles after that pass, while the
       latest start, the stop cost, the start margin and the stop cut-off
       charged 42 a leg. One stream alone with never-converging windows at
       a cap of 64 took 4,983 cycles from its ready time to its
       header with legs of 8 against 4,682 with one leg of 64, 43
       cycles for each of the 7 further legs. A window at the cap of 200
       with legs of 8 needs 24 cycles more than it was charged.
     - minor
     - The engine is unchanged and ``HB_LEG_COST`` is 43, so a first or
       resumed leg, which takes 42 cycles, is charged one cycle more. The
       constants built on it follow: a latest-start cost of 1,088, a stop
       cost of 782, a start margin of 113 and dispatch and resume cut-offs
       of 470 and 360. The window budget and the isolation arithmetic count
       43 a leg, which leaves the arithmetic closed for saves of up to 156
       cycles and 200 cycles short at the save bound of 356.
     - relay checker assertion ``a_leg_within_cost`` in every engine and
       top-level test, ``top_leg_cost``, and model self-tests
       ``GuardConstants``, ``LatestStart`` and ``StopCutoff``
   * - 50
     - Ingest forms a window's announcement from the stream's enable one
       cycle before the announcement shows. A disable that takes effect in
       that cycle lets the announcement out in the first cycle in which the
       stream reads disabled. The scheduler drops it, so the ports were
       right, but the ingest checker asked for the stream to be enabled in
       the cycle of the announcement and fired on legal input.
     - minor
     - The one-cycle overlap is part of the contract between ingest and the
       scheduler (Scheduler in the microarchitecture). ``a_window_order``
       asks for the stream to be enabled in the cycle before the
       announcement, so it accepts the overlap and still catches an
       announcement of a stream disabled earlier.
     - ``top_disable_at_announce``
   * - 51
     - ``a_start_live`` took ``$past`` of the load record that the context
       checker keeps per engine inside a generate loop. Verilator 5.052
       evaluates a sampled-value function of a variable declared in a
       generate block from the first iteration's copy, so engines 1 to 3
       checked engine 0's record. The check fired when a window started on
       engine 1 after the stream of engine 0's last window was disabled,
       and it could miss a start after a disable of the engine's own
       stream. ``a_abort_req_held`` read engine 0's load state the same way
       through ``|=>``.
     - serious
     - Both checks read registers of their own engine. No checker or
       testbench in the project applies ``$past``, ``$rose``, ``$fell``,
       ``$stable``, ``$changed`` or ``|=>`` to a variable declared in a
       generate block (Bound checkers in the test plan).
     - ``top_disable_beside_load``, and a copy of the design that lets a
       window start after its stream was disabled in its load on engine 1,
       caught by the rewritten ``a_start_live``
   * - 52
     - A window announcement selected its stream's period and formed the
       deadline sum (time, minus the lag, plus four periods) in the cycle it
       was written into the queue entries. Behind the ports' input delay of
       3.75 ns that path missed setup at the slow corner by 1.161 ns on
       1,193 endpoints after global routing of the scheduler.
     - serious
     - The scheduler registers every stream's time plus four periods each
       cycle, and an announcement only selects its stream's sum and
       subtracts the lag. No window joins its queue later, and the deadline
       takes the period of the cycle before the announcement (Scheduler in
       the microarchitecture).
     - ``a_push_deadline`` in every top-level test, mutant m37, and the
       scheduler's layout with ``make pnr``, whose routed view has no
       failing endpoint that fails only through the announcement ports
       (the block still misses setup on other paths)
   * - 53
     - The context lane of the commit unit wrote each window's 36 words and
       header into a single-port bank that the output reader read too, and
       the lane's writes came first. The lane can commit every 54 cycles,
       but a frame needs 37 writes and 37 reads of that port, so in a burst
       of lane commits the reader fell behind, the four frame slots filled
       and each commit waited for a slot. With the consumer always ready,
       lane commits took 71 to 84 cycles from their offer against the 66 of
       ``HB_SCHED_COMMIT_COST``, and windows were late in the lane bursts at
       a ``PERIOD`` of 547 and at the rated period.
     - serious
     - The context lane's bank is two two-port 256x32 macros side by side,
       written by the lane and the header on one port and read by the
       reader on the other, so the reader never waits for the lane (Commit
       in the microarchitecture). The lane writes only a slot that holds no
       unread frame, so the ports never meet on one address, which the
       macros do not order. The engine lanes keep their single-port banks.
     - ``top_guard_lane_burst_547``, whose lane commits now take 56 or 57
       cycles from their offer (56 to 62 in the other ``top_guard_lane_*``
       tests), commit checker assertions ``a_ctx_read_unbroken`` and
       ``a_ctx_read_other_slot`` in every top-level test, and mutant m59
   * - 54
     - A burst of sixteen never-converging windows with legs of 8, ready
       within 100 cycles of each other while every engine was idle (stream 0
       at weight 8 and cap 120, streams 1 to 15 at weight 1 and cap 34, each
       window within its share). Every weight-1 window was stopped after each
       leg for another weight-1 window holding one quantum, 47 stops in all.
       The four engines reached their leg boundaries together, their saves
       and restores met on the context banks, and the windows of streams 13
       to 15 were truncated after 32 of their 34 iterations.
     - serious
     - A running window whose rest fits its stream's share of the engines
       until its deadline, (70 n + 43 ceil(n / 8)) W <= 4 w T, joins the
       group that only an urgent window stops, unless a waiting window of the
       first two classes has a leg of credit (D >= 8). The test takes three
       registered stages beside the pick (Preemption in the
       microarchitecture).
     - ``top_share_burst_legs8`` and ``top_share_burst_legs8_staggered``,
       ``a_share_only_urgent_or_owed`` in every top-level test, the model's
       ``test_window_within_its_share_over_its_deadline``, and mutant m60
   * - 55
     - The lane ranks counted only heads that could already be committed
       without an engine. A running window stopped later joined the lane
       ahead of heads whose points had passed, and a pair's second window
       became a head only when its first window committed, so a later
       deadline took the lane first, and second windows behind first
       windows truncated on their engines needed the lane together. The
       timing model made three second windows of ``top_guard_lane_gap_burst``
       late with 61-cycle commits, and sixteen streams after a gap of four
       rounds at the rated period left windows late.
     - serious
     - Every head short of its commit and every second ready window count
       in the ranks of later heads. A head with a second window is
       truncated on its engine 298 + 66 r before its deadline, and a head
       committed from the lane with its second window queued holds the
       lane until that window's rank has settled (Deadline guard in the
       microarchitecture).
     - ``top_guard_lane_gap_pairs``, ``top_guard_lane_gap_burst``,
       ``top_guard_lane_burst_330``, ``a_rank`` and ``a_engineless_pair``
       in every top-level test, the model's
       ``test_lane_keeps_the_place_of_a_second_window``, and mutant m61
   * - 56
     - The checker ``a_dispatch_cutoff`` chose between the resume cut-off
       and a new window's cut-off by the preempted flag of the cycle before
       the offer. A head offered its resume in its first preempted cycle,
       which the dispatch offer allows since a lone arrival can outrank the
       pick, was held to the new window's cut-off of its rank, and the
       checker fired on a legal resume.
     - moderate
     - The check reads the preempted flag of the offer's own cycle, as the
       scheduler's start limit takes the resume limit for a head that is
       still being saved.
     - ``top_resume_first_cycle``, whose ``_resume`` verdict needs such a
       resume between the two cut-offs
   * - 57
     - The dispatch offer compared new candidates with the pick on the
       present keys and then encoded the chosen stream and decoded it again
       into every stream slot's head registers. The routed scheduler missed
       setup by 1.083 ns at the slow corner, where the RTL before the offer
       had missed by 0.346 ns.
     - serious
     - The offer sends one-hot dispatch enables and reservations, picks the
       engine in parallel for a new window and a resume, compares debts on
       the deficit registers, and lets the arrival hold choose between two
       prepared sets of enables as the last gate. The deadline entry
       subtracts the lag from the low bits only, and the stop cut-off
       builds both of its margins before the engine state picks one. Every
       change is proved sequentially equivalent with yosys, so no cycle
       moves.
     - the scheduler's layout with ``make pnr`` (see Known issues in
       *Humpback-BP* for its figure)
   * - 58
     - An engine whose incoming window was aborted in its first idle cycle
       after the save counted as free in that cycle, and the offer could
       reserve it for another window at once. The reservation then kept
       the incoming flag and owner of the aborted window, so the scheduler
       saw that window still loading beside the engine: the engine later
       passed to the dead window and stayed reserved and idle, and its
       stream was never dispatched again. A disable of a stream whose load
       waits beside a save, landing two cycles before the save ends, does
       this.
     - serious
     - A reservation clears the incoming flag. An engine is free only with
       no window incoming or with its load aborted in that cycle, so the
       new reservation leaves nothing behind. The other registers of the
       engine view were read for a reservation, a release and an abort in
       one cycle; none keeps a value of the released window.
     - ``top_disable_abort_at_save_end`` (``DISABLE_IN`` with
       ``AT_SAVE_END``), ``a_incoming_beside_save`` in every top-level
       test, and mutant m62
   * - 59
     - The share protection of entry 54 was lifted by any waiting window of
       the first two classes whose stream held a leg of credit. At weight 4
       and above one quantum is a leg, so in a burst of equal-weight windows
       every waiting stream was owed one, and each running window was
       stopped at the first leg boundary after its quantum. Sixteen
       weight-4 windows at cap 40 took 48 saves, and eight were truncated
       short of their caps, although every one fitted its share.
     - serious
     - The protection is lifted only by a waiting stream owed a leg whose
       weight is greater than the running window's. The owed flags and
       their greatest weight take two registered stages (Preemption in the
       microarchitecture). On the model the fairness run gives the same
       figures as before.
     - ``top_share_burst_equal4``, ``top_share_burst_legs8``,
       ``a_share_only_urgent_or_owed`` in every top-level test, the model's
       ``test_window_within_its_share_over_its_deadline``, and mutants m60
       and m63
   * - 60
     - The stop rule took the stream weights and the backlog straight from
       the configuration ports into the balance-per-weight products of the
       pick and the weight sum of the share test. The routed scheduler
       missed setup by 0.496 ns at the slow corner on those paths, more
       than the 0.346 ns given before the offer repair.
     - serious
     - The stop rule registers the weights and the backlog once and takes
       every product and sum from those flops. The weight sum and the
       share test's w are a cycle older, and the pick's B / w compare uses
       the weights of the cycle before; dispatch and commit still read the
       weight in their own cycle. The paths that came next after placement
       and after clock tree synthesis were restructured with no cycle
       moved, each proved sequentially equivalent with yosys: the first
       stage of the dispatch selection compares every pair of its group's
       leaves in parallel and takes the one that beats the other three, the
       stop cost finds the longest running leg from leg compares made
       before the engine state arrives, the deadline base (the time plus
       four periods) is a carry-select sum over bytes, and the offer finds
       two or more outranking arrivals with one tree, and the stop rule's
       greatest owed weight is a tree of maxima.
     - the scheduler's layout with ``make pnr``,
       ``a_share_only_urgent_or_owed`` with the same lags, and the proof
       and random run of the dispatch selection in ``make formal``
