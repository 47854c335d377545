Design review
=============

The plan was reviewed before any RTL was written, by reviewers who had only
the requirements and the plan. Each entry below is a case that broke the
plan, the fix that went into the specification, and the test or run that
shows it. A test marked *pending* does not exist yet and is listed with the
known issues in the README.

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
     - engine case ``eng_cap_solution`` (solution on the last iteration
       before the cap); leg-boundary and save cases pending
   * - 2
     - Five equal-weight streams, four never-converging windows at the start
       of 64-iteration legs: a within-share window needing 170 iterations
       waits about 5,200 cycles and ends near cycle 17,700.
     - serious
     - Preempt the over-share engine whose leg boundary comes first. Leg
       length 8 to 64. "Within share" is defined with the worst preemption
       wait.
     - pending (preemption not built)
   * - 3
     - Leg initial passes were not counted: with legs of 6 a 200-iteration
       window needs about 16,044 cycles on a free engine.
     - serious
     - Leg length at least 8, window budget stated, schedule reload skipped
       when the engine holds the copy.
     - engine case ``eng_budget_cap200`` (cycles from start to done at cap
       200 with legs of 8)
   * - 4
     - Read as 3% of each stream's own share, the fairness target allows a
       weight-1 stream about 2 iterations of error per 80,000 cycles.
     - serious
     - The review's percentage-point reading was later found to accept a
       starved stream (entry 18), so the target stays as written and the run
       reports both deviations.
     - pending (``make perf`` not built)
   * - 5
     - A low-weight stream's ring fills under saturation, rounds are dropped,
       and a silent restart of the stream corrupts the consumer's Pauli
       frame.
     - serious
     - Truncation at the deadline keeps rings within 12 rounds. A gap over 4
       or a stale sequence number halts the stream with an error until the
       host disables and re-enables it.
     - ``top_packet_errors`` (halt, log entry, interrupt); truncation pending
   * - 6
     - A window preempted or held behind a full output buffer survives a
       disable and re-enable, then writes a stale carry, releases the new
       stream's ring rounds and emits a frame.
     - serious
     - Per-stream epoch in every tag, disable retires the window at once,
       enable refused until it is retired.
     - ``top_disable_midpacket``, ``top_disable_commit`` and
       ``top_disable_commit_end`` (disable around a packet and a commit);
       the preempted-window and full-buffer cases are pending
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
     - pending (preemption not built)
   * - 10
     - One unused data port leaves 863 writers for 864 words, so every code
       with a degree-2 qubit was refused.
     - minor
     - An unused port reads zero and writes a pinned +infinity into its word.
     - engine case ``eng_deg2``
   * - 11
     - One context port under saturation keeps engines idle about 19% of the
       time.
     - minor
     - Context SRAM banked by stream, preemption only past one quantum.
     - pending (``make perf``)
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
     - the top-level scoreboard masks the late flag in every test
   * - 14
     - An idle engine keeps a schedule of copy A while the host rewrites and
       commits copy A. A later window of that class is sent to the engine,
       the reload is skipped, and the window is decoded and checked on the
       old graph.
     - serious
     - Any host write into a copy, and any commit that makes it active,
       clears every engine's held flag for that copy.
     - top-level case ``top_stale_schedule``
   * - 15
     - A window that never reached an engine has no defined outcome at its
       deadline. Its rounds are never released, the ring fills and the stream
       loses synchronization.
     - serious
     - At the deadline such a window is committed without an engine: zero
       correction, late and unconverged flags, rounds released, events folded
       into the next carry.
     - pending (truncation not built)
   * - 16
     - Earliest-deadline order can start an in-share window too late behind
       other in-share windows (weight 8 against fifteen weight-1 streams).
     - serious
     - A window whose latest start has come is dispatched first, preempting
       an over-share engine at its leg boundary if needed.
     - pending (not built)
   * - 17
     - An unused data port whose word belongs to a real check XORs its
       variable's decision into that check's parity, so a degree-2 code
       rejects correct solutions.
     - serious
     - An unused port contributes nothing to the parity. Its word may belong
       to an empty slot of a real check.
     - engine case ``eng_deg2`` (toric code, qubit degree 2)
   * - 18
     - Read as 3 percentage points, the fairness target passes a weight-1
       stream that gets no iterations at all.
     - serious
     - The target is 3% of each stream's own weighted share, as written. A
       weight that misses it is listed as a known issue.
     - pending (``make perf``)
