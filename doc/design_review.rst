Design review findings
======================

The architecture was reviewed before design work by reviewers who had no part
in it, and a second review of the plan followed. Each finding below is a
failing case worked through the plan, the fix taken into the architecture and
the specification, and the test or run that covers it. Tests are named by
their ``+TEST`` value in ``dv/tests/testlist.txt`` and run in both builds.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 32 23

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Layer 0 leaves a check unsatisfied, a later layer flips one of its
       variables and the final decision satisfies every check. A proxy stop
       rule ran on and, at the iteration limit, flagged a valid correction
       invalid.
     - high
     - Exact stop rule. Sweep k+1 evaluates every check on sweep k's final
       hard decisions, and a parity-only pass follows the last sweep of
       every phase that ends without success. The floating-point reference
       tests H e = s after every sweep.
     - ``late_flip_r1``, ``random_plain``, ``cases_plain``
   * - R2
     - Every check is satisfied at its update but a late flip breaks one. U
       was 0, so no trial could lower it and the candidate list was empty.
     - high
     - First fixed by counting late flips into U. Since the revision below
       the count is exact (X1), so U = 1 here and every variable of the
       broken check is marked as touching it.
     - ``late_flip_r2``, ``search_r2``
   * - R3
     - Six strong oscillators end in one row, and a per-row cap of four
       offers kept weak candidates instead.
     - medium
     - Exact pipelined K-best over every offer of the sweep, one full row
       per cycle.
     - ``search_r3``, ``tb_osc``, ``search_random``
   * - R4
     - A budget-exhausting job at N = 4096 ran past the bound, because the
       result packet and the trial transitions were not counted.
     - high
     - IC is the longest sweep with a fixed boundary slot, and RC holds the
       initialization, the parity-only pass and the result packet.
     - cycle bound on every job of every test, ``search_out_of_image``,
       ``search_oscillator``
   * - R5
     - A table rewritten after commit ran with stale flags and dimensions and
       reported false success.
     - high
     - Accepted table writes clear the committed state, a commit is refused
       while jobs are queued or running, and table writes are refused during
       the check pass.
     - ``commit_rules``, ``commit_refused_length``
   * - R6
     - A reset in mid-packet turned the packet's tail into the next job's
       syndrome.
     - high
     - Job tag on the syndrome stream. The waiting job accepts only its own
       tag and other packets are drained.
     - ``reset_traffic``, ``reset_ports``
   * - R7
     - A syndrome packet that never arrives hung the block, because abort
       acted only at sweep boundaries.
     - medium
     - Abort ends a waiting or initializing job at once, and its packet is
       drained by tag.
     - ``abort_waiting``
   * - R8
     - In the small build at depth 2 a capture went to slot 2, which wrapped
       onto slot 0, and a first trial captured its own forced posterior.
     - high
     - Capture only into an existing slot below the depth, and capture the
       posteriors before the forced adjustment.
     - ``search_oscillator`` at maximum depth, ``search_random``, slot
       assertions in the run controller's checker, restore self-test of the
       model
   * - R9
     - 455 weight-9 checks in the small build need 455 rows, more than the
       256 planned.
     - high
     - ``W_MAX`` is 512 in the small build and 320 in the large build.
     - ``worst_packing``
   * - R10
     - A 2-round [[144,12,12]] window has 18 rows at 64 lanes, and a drain at
       every sweep boundary cut utilization to about 75%.
     - medium
     - Sweeps issue back to back inside plain BP and trials, with a
       one-cycle hold of the next sweep's first write-back.
     - ``window_r10``, ``cases_plain`` (utilization from the performance
       counters)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 32 23

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A lost syndrome packet made every later job drain its own packet and
       hang, and a lost TLAST did the same.
     - high
     - A packet whose tag matches a younger waiting job rejects the older
       waiting jobs with ``SYND_MISSING``. A programmable timeout rejects a
       job whose packet never comes.
     - ``synd_missing``, ``synd_timeout``
   * - S2
     - A window missing a whole round still had the right number of beats and
       decoded to a wrong success.
     - high
     - The last beat carries the bit count, which must equal M.
     - ``synd_bitcount``
   * - S3
     - U counts a check that a later late flip fixes, so a better sweep may
       not be captured or returned.
     - medium
     - Fixed by the revision below (X1). Every sweep is decided on its
       exact count one sweep late.
     - ``exact_x1``, best U checked against the weight of H e + s for every
       returned correction
   * - S4
     - A packet arriving before its job's submit was drained and the job
       hung.
     - high
     - The syndrome port holds TREADY low at a packet boundary while no job
       waits for a syndrome.
     - ``packet_early``
   * - S5
     - An abort landing just after its job finished killed the next job.
     - medium
     - The abort write carries the job's tag and acts only on a job with that
       tag.
     - ``abort_race``

Revision: exact unsatisfied count
---------------------------------

The first implementation ordered snapshots, minima and the search by an
upper bound on the unsatisfied count (S3). The architecture was revised so
that every sweep is decided on its exact count X, the weight of H e + s, when
the next sweep's exact path or a parity-only pass has evaluated it. A
reviewer who had no part in the revision worked cases through the revised
plan, and the findings X2 to X5 were fixed in it before the RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 32 23

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - X1
     - Sweep 5 leaves two checks unsatisfied. In sweep 6 one check fails at
       its update and a later late flip repairs it, so only one check stays
       unsatisfied, but the upper bound reads 3. Sweep 6 is neither captured
       nor returned, and a trial of the same shape never pushes.
     - high
     - Every decision uses X from the next sweep or the pass. Capture into
       a spare that is kept on a new minimum, touch marks from exact
       parities, best U is the exact count.
     - ``exact_x1`` (plain-BP base with best U 1, trials that push through
       a late flip in their last sweep), best U check in the scoreboard
   * - X2
     - The pass, or sweep k+2, issues right behind the sweep that decides
       sweep k. Its first capture writes land in the slot that still holds
       undecided sweep k, so the base mixes rows of two sweeps.
     - high
     - Two spares used in turn, written at write-back. The decision frees
       or swaps its spare in the cycle the next sweep's first row writes.
       An assertion checks that no capture writes a level slot or an
       undecided spare, and a proof checks the slot map.
     - ``exact_x2`` (new minimum at the next-to-last sweep of plain BP and
       of a trial, one-row and two-row tables), slot-map proof, restore
       check in the scoreboard
   * - X3
     - A job aborted in its first sweep returns the previous job's
       correction under its own tag, because the output buffer still holds
       it.
     - high
     - An abort returns the job's best decided hard decision, or no
       correction and best U zero when no sweep was decided.
     - ``exact_x3`` (abort in sweep 1 after a job with a nonzero
       correction, aborts stepped across the last sweeps and the pass)
   * - X4
     - After a pop, the first sweep of a level-0 trial decides the popped
       branch's last state again as its own minimum and pushes an unrelated
       spare with another branch's list.
     - high
     - The first sweep of every phase discards its count, offers and list.
     - ``exact_x4`` (depth 2, a level-1 branch ends below the level-0
       trials that follow its pop)
   * - X5
     - The candidate rule still marked touches by fast parity and late
       flips, and the bound still assumed free restores.
     - medium
     - Touch by exact parity on the previous sweep's decisions, offers with
       the count before the history shift. The restore window is bounded
       by IC and RC counts one window per trial.
     - ``exact_x5`` (random search jobs, one-row tables, full-budget jobs
       with deep pops), the cycle bound on every job, restore windows
       checked against IC


Review of the implemented revision
----------------------------------

The RTL, specification and testbench of the revision were reviewed, after
they were written, by a reviewer who had no part in them. The reviewer read
``chv_bt``, ``chv_bt_decide``, ``chv_bt_snap``, ``chv_synd`` and the
sections of the interface specification named above, and worked the cases
below by hand. F1 and F2 were defects of the RTL or its constants. A1 to A4
were gaps or ambiguities of the specification.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 32 23

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - A phase whose last rows need up to three extra drain cycles (e of
       the interface specification, Cycle bound) ends later than the
       constant of the final drain allowed, so RC was one cycle short and
       the pass summary could come after the last row that the bound
       counted.
     - medium
     - ``CHV_FINAL_FIXED`` and RC gained the missing cycle, with e up to 3
       stated in the specification. An assertion checks that every summary
       follows the last row issued within the stated drain.
     - ``summary_after_last_row`` in ``chv_bt_sva`` and ``chv_synd_sva``,
       cycle bound of every job in ``exact_x2`` (one-row tables) and
       ``exact_x5``
   * - F2
     - A candidate list formed for a sweep that a job start or a pop made
       stale could still be saved at the next level, because its keep mark
       outlived the sweep.
     - high
     - Keep marks are cleared when their sweep is dropped, and a list is
       saved only in the step that owes it.
     - ``stale_list_never_saved``, ``saves_in_step`` and ``saves_bounded``
       in ``chv_bt_sva``, ``exact_x4``, ``exact_x5``
   * - A1
     - The abort rule said that an abort returns "the best hard decision",
       which could be read as the best of the sweeps issued so far,
       including sweeps not yet decided.
     - low
     - The specification names the best decided hard decision of the job,
       and no correction with best U zero when no sweep was decided.
     - ``exact_x3``
   * - A2
     - The result header cannot tell an abort at the boundary of the last
       sweep from an abort during the pass, because both decide the same
       sweeps.
     - low
     - The specification states that both readings are valid. The
       scoreboard accepts either, and a test requires the pass reading at
       least once so that the pass path is taken.
     - ``exact_x3`` (aborts stepped across the last sweeps and the pass,
       at least one ending with the pass's decision)
   * - A3
     - An abort write in the cycle of the pass summary, or of the search's
       end that would end the job without success, had no stated outcome.
     - low
     - A row of Requests that meet: the job ends aborted with the
       correction, best U, iterations, trials and sweeps of its invalid
       result.
     - ``exact_x3``
   * - A4
     - The restore window and the abort cut-off were stated without the
       cycle they count from, so the testbench and the RTL could differ by
       one cycle.
     - low
     - The abort cut-off is the next trial's launch cycle, 10 + p cycles
       after the pass summary and one cycle before its first row is issued.
       The testbench charges a restore window with the cycles strictly
       between the issue of the phase's last row and that of the trial's
       first row, as the cycle bound does.
     - restore window check of ``chv_restore_mon`` against IC on every
       restore, ``restore_window_within_ic`` in ``chv_bt_sva``

Review of the timing changes
----------------------------

The changes that shortened the failing paths (the check scan by pairwise
compares, the check-state read in IS, Q unsaturated into SC, the register
stage of the check pass and the grouped rank compare of the oscillation
merge, see the synthesis notes, Timing changes) do not change the
architecture. They were still reviewed, after they were merged, by a
reviewer who had no part in them, against the interface specification and
the microarchitecture. The reviewer
compared the new scan with a reference of the specification on 20,000 rows
of the small build and 50,000 rows of the large build, checked the clamp of
Q on all 512 values, the lowest-index trees exhaustively at widths 4 and 16,
and the grouped compare on 400,000 pairs, and found no RTL defect.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 32 23

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - The scan stage's message register was renamed, and the bind of the
       restore monitor still named it, so the monitor read an undriven
       implicit net and every test with a trial failed.
     - high
     - The monitor takes the unsaturated Q at full width and sets the
       default net type to none, so a missing name fails to compile. It
       reports an error when the design restored and no row was compared.
     - every top-level search test, the planted faults of
       ``dv/mutants/restore_faults.sh``
   * - T2
     - The synthesis notes stated that a commit ends two cycles later. The
       delay is two cycles for a passing table and for a fault in row W - 4
       or earlier, one for a fault in the last three rows and for the
       table-wide codes, and none for ``DIMS``. The review first gave two
       cycles for every fault before the last row, which V10 corrected.
     - low
     - The synthesis notes state the delays. No latency of the
       specification depends on the drain of the check pass.
     - ``errors_basic`` (every commit fault), ``commit_rules``,
       ``tb_code_check``
   * - T3
     - Mutants m04 and m05 named lines that the scan rewrite removed.
     - low
     - Both now mutate the code that took over their job, with the reason
       in the table's note column.
     - ``make mutants``
   * - T4
     - The unit testbench of the check-node unit tied the restore input
       low and drove no lane of an invalid descriptor.
     - low
     - ``tb_cnu`` mixes restore rows with same-row writes of every forward
       case and drives invalid descriptors, with counters that fail a seed
       that misses a case.
     - ``tb_cnu``, the planted faults of ``dv/mutants/cnu_faults.sh``
   * - T5
     - Normalization of the check state now sits on the same-row forward,
       inside the posterior loop, which has 0.02 ns of ideal-clock margin
       left in the large build.
     - low
     - Fixed later. SC builds the check state from its normalized lane
       magnitudes, and WB writes and forwards it without normalizing (see
       the review of the release timing changes).
     - ``make synth``

Review of the release timing changes
------------------------------------

The one-level oscillation sort with its nine-cycle list and five-entry save
queue, the check state normalized in SC and the late select of the refusal
counter were reviewed after they were merged, by a reviewer who had no part in
them. The cases below were worked by hand against the interface
specification and the microarchitecture. The check-node unit of 0399c21 was run in lockstep
with the new one under ``tb_cnu``, and a scratch monitor bound into ``chv_bt``
timed every list, launch and restore window in 21 runs of the search and
exact tests. The review found one stale pair of constants, one untested
cut-off and no RTL defect.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 32 23

   * - Case
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - V1
     - List content and order. Rows with every lane offering, rows with no
       offer, one-row sweeps on consecutive cycles and a reset while lists
       are in the sort were worked through the new stages. Each merge level
       now loads its own register under the valid of the stage before it,
       so a row keeps its own data through every level. The running list
       restarts on the first-row flag and is read in the cycle after the
       last row's merge, before the next row can overwrite it. A reset
       clears every stage valid and every list stage, so no list of a sweep
       before the reset comes out.
     - none
     - The merge network is unchanged and only registers were inserted.
     - ``tb_osc`` (every list against a sort of all offers of the sweep,
       including empty, short, full and equal-key lists, one-row sweeps one
       cycle apart), ``search_reset_restore`` (resets stepped across the
       pass list)
   * - V2
     - Save queue. On a one-row table the sweeps are two cycles apart, so
       the summaries at s - 8, s - 6, s - 4, s - 2 and s all wait for their
       lists at once, because the list of summary s arrives at s + 9. The
       list of s - 8 is taken at s + 1, before the next summary at s + 2,
       so a sixth entry never comes. A sixth would shift its mark out of the
       five-bit queue and drop a kept list.
     - none
     - Five entries are reached and never exceeded, so four would not be
       enough and five are.
     - ``exact_x2`` and ``exact_x5`` (one-row tables, five saves pending in
       the monitor run), ``search_random``, ``saves_bounded`` in
       ``chv_bt_sva``
   * - V3
     - List latency and RC. From the issue of the last sweep's last row in
       cycle c, the summary comes at c + 6 + e, the pass summary P at
       c + W + 12 + e, the pass list at P + 9, the end of the wait for saves
       at P + 10, the ready candidate at P + 11 + p, the launch at
       P + 13 + p and the first row at c + W + 26 + e + p. The W + 25 + e + p
       cycles strictly between the two issues are at most 27 + S for W = 1
       (e at most 2) and 29 + S for W = 2, which equal IC. A search that
       finds no candidate ends at P + 11 + p, which is within the final
       pass term W + 25 + S of RC.
     - none
     - The specification, the bound checkers and the testbench's ``ic()``
       and ``rc()`` agree with these cycles. In the monitor run every list
       came exactly 9 cycles after its summary (6,114 lists) and every
       restore window was exactly W + 26 + e + p (995 windows).
     - cycle bound of every job and ``chv_restore_mon`` in ``exact_x2``,
       ``exact_x5``, ``search_random`` and ``search_oscillator``,
       ``restore_window_bound``, ``restore_window_within_ic`` and
       ``final_pass_bound`` in ``chv_bt_sva``
   * - V4
     - Abort cut-off. A write performed at P + 13 + p meets the launch, so
       the job ends and the trial is not counted. A write at P + 14 + p
       reaches the trial, which ends at its first sweep boundary. No test
       placed an abort in this window. ``exact_x3`` runs no search, and in
       ``abort_running`` (both builds, seeds 1 and 2) no abort landed
       between a pass summary and a launch.
     - low
     - ``abort_launch`` submits one search job for each cycle of a range
       that covers the end of plain BP and the first launch, with the abort
       one cycle later each time. In the small build the aborts met every
       cycle from P + 1 to the launch at P + 13 and the first row's issue,
       and every result matched the model.
     - ``abort_launch``
   * - V5
     - ``CHV_IC_FIXED`` and ``CHV_FINAL_FIXED`` in ``rtl/chv_defs.vh`` still
       give 22 + S (24 in the small build, 26 in the large build), the terms
       from before the list latency grew by three cycles. With W = 1 in the
       small build, a restore window with e = 2 and p = 1 has 29 cycles
       between its issues, and 2W + ``CHV_IC_FIXED`` allows 26. No RTL file reads
       the two defines.
     - low
     - Fixed. The defines are 25 + S (27 small, 29 large).
     - ``bound_constants``
   * - V6
     - Check state. The lanes of each check are still selected on the
       magnitudes before normalization, so ties and positions are as
       before, and min1n, min2n and the weight-one norm(31) are the same
       function of the selected lane for every factor. ``job_norm`` loads
       only at job start, after the rows of the previous job were dropped,
       so SC sees the factor that WB saw before.
     - none
     - In lockstep under ``tb_cnu``, the old and new units gave identical
       state writes, ``rd_r_old``, ``wb_r_new`` and ``wb_cs_old`` in 38,363
       writes over five seeds of both builds and all four factors, with
       weight-one checks and every forward case.
     - ``tb_cnu``, ``test_norm_order.py``
   * - V7
     - Refusal counter. The select after the add gives the same count as
       the add of the refusal bit, and the clear still wins. A refusal and a
       ``CNT_CLEAR`` write cannot fall in one cycle, because both are
       ``s_axil`` writes and the port takes one write at a time.
     - none
     - Same function as before.
     - ``queue_full``, ``commit_rules``, ``register_map``

Review of the check pass register stage
---------------------------------------

Commit ``d823b82`` registers the bank crossbar of a table row in stage B of
``chv_code_check`` and moves the pass-state lookups, the fault select and
the pass-state writes to a new stage S, ahead of the flag write in stage C.
The change was reviewed after it was merged, against the check pass, edge
table and loading sections of the interface specification. The check pass
of ``d823b82`` was run in lockstep with those of ``70a714a`` and of
``7803f88`` (before stages L and S) on the same tables, in five seeds of
each build. The three units gave the same results on 3,550 commits: 1,472
passing tables, 1,557 row faults (964 of them in the last four rows), 218
``DIMS``, 72 ``EDGES`` and 231 ``CHECK_MISSING`` faults. The runs also cut
187 commits by a reset. The lockstep harness was a scratch testbench and is
not kept. The new unit testbench ``tb_code_check`` compares the unit with a
model of the specification. The review found no RTL defect. It corrected the
delays that the synthesis notes gave for the end of a commit.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 32 23

   * - Case
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - V8
     - Pass-state hazard. Row r reads the variable, layer and check seen
       bits in S, and row r - 1 wrote them at the end of its own S cycle,
       so row r sees them without a forward. The clear of the layer bits
       at a layer end is written in the S cycle of the layer-end row,
       after that row's own check has read them. The variable bits are
       cleared between the passes only once every stage valid is low, and
       ``drained`` now includes ``s_valid_reg``.
     - none
     - Lookups and writes of the pass state sit in the same stage, as
       they did in B before.
     - ``tb_code_check`` (repeats from the row before, first and last
       occurrence of every slot of a passing table), the lockstep run
   * - V9
     - Fault with rows in flight. A row fault in S sets ``fault_reg`` at
       the end of that cycle, in which row r + 4 is still issued. Up to
       four later rows drain through S and C behind it. Their fault select
       is blocked by ``fault_reg``, so the first fault keeps its code, row
       and index, and their pass-state and flag writes serve only a table
       that has failed. No backward pass follows.
     - none
     - The first fault wins as before, and the pass waits for the drain.
     - ``tb_code_check`` (faults in each of the last rows and earlier,
       two faults in one table), the lockstep run
   * - V10
     - Commit drain. Stage S adds one cycle to the drain of each pass and
       finds a row fault one cycle later, so one more row is issued after
       it. Against ``70a714a`` a commit ends two cycles later for a passing
       table and for a fault in row W - 5 or earlier, one cycle later for a
       fault in the last four rows and for ``EDGES`` and
       ``CHECK_MISSING``, and no later for ``DIMS``. The synthesis notes
       gave four, two and zero cycles against the pass before both stages,
       unmeasured. A fault in row W - 4 ends three cycles later there, and
       one in the last three rows two. T2 gave two cycles for stage L for
       every fault before the last row, where a fault in the last three
       rows ends one cycle later.
     - low
     - The synthesis notes give the cycle of ``finish`` from the stage
       count, W and the faulty row, measured on all three units, and T2
       is corrected. For a passing table of ``W_MAX`` rows the pass
       counter of ``chv_code_sva`` reaches 2 W_MAX + 13, within its bound
       of 2 W_MAX + 16. No latency of the specification depends on the
       drain.
     - ``tb_code_check`` (cycle of ``finish`` and count of flag writes on
       every commit), the lockstep run
   * - V11
     - Results at the ports. Fault codes, rows and indices were the same
       in all three units and in the model, including tables with two
       faults in one row, which follow the order of the fault table. Every
       flag write of a passing table was the same. For a failing table
       each unit wrote the flag rows of the one before it and at most one
       more forward row.
     - none
     - Only the end of a commit moved.
     - ``tb_code_check``, ``errors_basic``, ``commit_rules``
   * - V12
     - Top-level tests and mutants. ``errors_basic``, ``commit_rules`` and
       ``settings_errors`` pass in both builds (10 runs). ``errors_basic``
       plants each row fault in row 0 or 1 of a two-row table, so it meets
       only the drain after a fault in one of the last two rows.
       Mutants m12, m13 and m14 are found at lines 455, 572 and 578 and
       killed by ``random_plain``.
     - low
     - ``tb_code_check`` draws faults at every distance from the end of
       the table and checks the drain after each. It is in the test list
       in both builds and fails on the check pass of ``70a714a``, on each
       of m12 to m14 and on three other planted faults run on copies.
     - ``tb_code_check``, ``make mutants``
   * - V13
     - Names, comments and reset. The S registers follow the stage
       naming. Their data registers are not reset and are qualified by
       ``s_valid_reg``, which is reset with the other valids. The pass
       state and the totals are not reset and are cleared in
       ``PASS_DIMS`` before a row reads them. ``bank_hit`` and
       ``bank_row`` are now plain copies of ``s_bank_hit_reg`` and
       ``s_bank_row_reg``. Stage S declares 1,252 register bits in the
       large build, and synthesis counts 1,231 more registers than on
       ``382e8fd``. The file holds 530 lines of logic.
     - none
     - Nothing relies on an initial value, and ``make lint-small
       lint-large`` passes.
     - ``tb_code_check`` (resets within a commit)
   * - V14
     - Timing. ``make synth-large`` on ``cd45c0e``, whose RTL is that of
       ``d823b82``, meets ``check_pass_stages`` with +0.88 ns, where
       ``382e8fd`` failed it by 2.24 ns. The worst path of the group now
       runs in stage L, from ``l_desc_valid_reg`` to ``b_early_index_reg``.
       The worst ideal-clock endpoint of the build is the posterior loop
       at -0.26 ns. The README and the synthesis notes still gave the
       failing check pass as an open issue.
     - low
     - The README, its synthesis target and the synthesis notes give the
       figures of ``cd45c0e``. The reduced and the small build were not
       synthesized again.
     - ``make synth-large``
   * - V15
     - Area. The write of the check seen bits decodes the check index of
       each of the ``CPW`` descriptors against all ``M_MAX`` bits. A
       progress note of the large synthesis counted about 9 % of the
       gates at that line. The decoder is older than stage S, which only
       moved its inputs from B to S registers.
     - low
     - Open. No change was made in this review.
     - ``make synth-large``

Review of the post-processor specification and RTL
---------------------------------------------------

The post-processor interface specification, its microarchitecture, the
``chv_osd_*`` RTL, the Python reference and the post-processor tests were
reviewed after they were written, independently of their design. Cases were
worked by hand through the specification and the RTL, the cycle
bound and the phase budgets were recomputed with the Python reference, and
P1 and P3 were run as scratch tests of the post-processor testbench in the
large build. The three faults below are in the specification. Working P3
through the RTL afterwards showed that a table beat offered in the first
reset cycle was still written, which the specification forbids.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 32 23

   * - Case
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - P1
     - The architecture budgeted about 10,500 cycles (165 us) per job at the
       large build's limits. In the large build the ``bound_worst`` job with
       tag 3 takes 13,348 cycles from its take to its last beat, under a
       bound of 17,370. The terms of the bound at the limits add up to
       19,563 cycles (306 us): 12,358 for the residual walk of 4,095 columns
       of weight 4 packed from edge 2 with every h = 1, and the 7,205 that
       the specification gives for the other terms. The walk reads a word
       shared with the previous column once, so each such column takes 2
       cycles, but the bound charges ``W_j + 1 = 3``. A job on that table
       took 9,522 cycles under a bound of 13,868. The 7,205 cycles also
       assume 137 candidates with every used column flipped, which cannot
       occur together, because only two free columns are ever flipped.
     - medium
     - Open. The bound stays a safe upper bound and every test job meets
       it. A tighter charge for a shared first word and a worst-case total
       that can occur are not yet in the Cycle bound section. Listed in the
       known issues.
     - cycle bound of every job, ``bound_worst``. No test checks the
       tightened charge yet.
   * - P2
     - The specification says that a model built from it alone predicts
       every result field. The outcome of an abort depends on the cycle in
       which the header is first presented, and the specification bounds
       that cycle but does not give it. With the header presented in cycle
       T + D, an abort in cycle T + D - 1 ends the job aborted, and one in
       T + D leaves it a success. A model cannot tell the two apart without
       the port.
     - low
     - Fixed in the specification. The Abort section states that the
       outcome follows the first cycle in which the header is presented,
       which a model takes from the port, as the scoreboard does.
     - ``abort``
   * - P3
     - The Clock and reset section lets the host commit again after a reset
       without reloading the table. A reset that cuts a table write burst
       leaves the beats written before it. Table A (N = 120, M = 70, weight 4
       per column) was committed, a burst of table B over the check indices
       was cut by a reset after ten or eleven beats, and a commit with A's
       N, M and E ended committed. The first ten or eleven columns then hold
       B's checks and the rest A's, so every later job decodes against a
       matrix that is neither A nor B.
     - medium
     - Fixed in the specification. The Clock and reset section states that
       the beats taken before the reset stay written, so a host whose write
       was cut by a reset must write the table again before it commits. The
       table no longer writes a beat offered while the reset is low, and the
       checker ``no_write_in_reset`` holds it.
     - ``reset_traffic`` with ``no_write_in_reset``. No test commits the
       mixed table, because ``reset_traffic`` cuts a burst that rewrites the
       committed table with the same contents.

.. list-table:: Findings of the architecture review
   :header-rows: 1
   :widths: 5 32 8 32 23

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - O1
     - A table of N = 1,001 and M = 1,000 committed after one of N = 4,096.
       Soft values in the pad of the last beat were selected, their columns
       came from stale pointers that the pass never checked, and flipping
       pad variable 1,001 gave success with H e differing from s. Pad
       syndrome bits set to 1 gave a false uncovered.
     - high
     - The pad is ignored. Syndrome bits at or above M are 0, soft values
       at or above N are left out of the histogram and the list with h = 0,
       and the correction is 0 above N.
     - ``random`` (first table at the limits, smaller tables after it,
       random pad content, every result against the model and H e = s)
   * - O2
     - A commit of M = 2,100 in the large build. Check 2,050 passed the
       range test but aliased to check 2 in an 11-bit field, and the 33rd
       syndrome beat overwrote word 0, so the job solved another system. N =
       4,100 overran the pointer and soft-value memories.
     - high
     - The commit checks N, M and E against the build before the pass, with
       the codes ``N_RANGE``, ``M_RANGE`` and ``E_RANGE``.
     - ``commit_dims`` (zero, the limit, just above and far above for each,
       a job after each)
   * - O3
     - The phase budgets did not add up to their total. The final check was
       costed at four checks a cycle, though 128 weight-16 columns from
       offset 1 mod 4 take 640 cycles with their pointer reads, and a walk
       without word reuse needed far more reads than budgeted.
     - medium
     - Each visited column is charged its pointer reads and the words it
       spans, and the walk reads pointers and words in parallel and reuses a
       shared word. See P1 for the total.
     - cycle bound of every job in every test, ``bound_worst``
   * - O4
     - An unsolvable job left pivotless row 180 with augmented bit 1, and
       the next job, solvable in 20 rows, then failed or took the stale row
       as a pivot. Stale covered flags could hide the next job's uncovered
       check.
     - medium
     - The array, the pivot flags and the covered flags are cleared in the
       build's first cycle.
     - ``after_fail`` and ``tb_osd_elim`` cover the array and pivot flags.
       ``stale_cover`` covers the covered flags with an uncovered job whose
       only uncovered check was covered by the columns of the uncovered or
       unsolvable job before it, and a solvable job with fewer rows after
       each, every pair counted and required.
   * - O5
     - An abort written while m_axis stalled after a success header and 10
       of 64 correction beats could not end the job without cutting the
       packet. An abort while idle or in the take cycle had no rule.
     - medium
     - An abort acts only on a job taken at or before the write whose header
       has not been presented. Otherwise it is dropped and not kept.
       ``STATUS`` bit 8 shows whether it took effect, and the take cycle is
       specified.
     - ``abort`` (idle, take cycle, each phase, cycle before the header,
       stalled result, rejected job, buffered job, each required)
   * - O6
     - The final check tests H x = r against the walk's own residual, so a
       walk fault such as an OR in place of an XOR on a shared word still
       reported success.
     - low
     - The final check is specified as a check of the elimination and the
       candidates only. The scoreboard checks H e = s on its own.
     - H e = s on every success of every test in the scoreboard
   * - O7
     - The check-to-row map was read before it was ever written, so a
       netlist simulation read unknown values and the build went unknown.
     - low
     - The map is cleared once after every reset, before the first job is
       taken.
     - Not yet covered. No gate-level run of the post-processor exists,
       because the gate-level target simulates the decoder only.
       ``reset_start`` and ``tb_osd_elim`` check the timing of the clear.
   * - O8
     - Run after Chivilcoy-BP, whose result carries no posteriors, the block
       saw equal magnitudes and selected by index order.
     - low
     - The documents say where soft values come from, and the measured
       figures use the floating-point min-sum's posteriors.
     - The introduction of the interface specification and the README's
       post-processor section state the source, and the first line of each
       case file names the scaled posteriors used.

Review of the same-row forward and the descriptor walk
------------------------------------------------------

The same-row forward of ``chv_vnu`` (merge ``fca9aad``) and the descriptor
walk of the check pass with the result handover without ``res_ready``
(merge ``74ba889``) were reviewed after they were merged, by a reviewer who
had no part in them. The reviewer read both changes against ``510f29f``,
``chv_vnu_bank``, ``chv_bt_pipe``, the table memory of ``chv_code``, the
Same-row forward and Check pass sections of the microarchitecture, the
Loading the code section of the interface specification, ``tb_vnu``,
``tb_code_check`` and their checkers, and worked the cases below through
the RTL. ``tb_vnu`` and ``tb_code_check`` (four runs each), and
``back_to_back``, ``layer_hazard``, ``late_flip_r1``, ``random_plain``,
``search_reset_restore``, ``errors_basic``, ``commit_rules`` and
``worst_packing`` (30 runs over both builds) passed on ``fca9aad``. Eight
faults were planted on copies of ``rtl/`` to see which cases the tests
reach. The review found no RTL defect. Two faults of the walk escaped the
random tables of ``tb_code_check`` in some runs, and directed tables were
added for them. With the directed tables the four runs of ``tb_code_check``
pass in the team simulator and in Verilator.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 32 23

   * - Case
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - B1
     - Select of the forward under every advance pattern. With both
       enables high RD takes the DE row and WB the SC row, under an RD
       stall RD keeps its row while WB takes the SC row, and under a hold
       both keep theirs, also when RD is stalled behind the hold. The next
       rows are chosen by ``rd_load`` and ``wb_load``, the enables of the
       stage registers themselves, so ``rd_forward_hit_reg`` in cycle t
       equals the row compare of the RD and WB bank fields in cycle t, which
       the bypass of ``510f29f`` used. A bubble into WB or RD leaves the
       select on stale rows, but then ``wb_valid`` is low and the forward is
       off, or ``rd_valid`` is low and the row is discarded. ``rd_stall`` is unchanged, so no
       stall and no latency were added, and the posterior, h and Q are the
       same bit for bit.
     - none
     - The select is that of the bypass, registered one cycle early.
       Planted on copies, a WB choice that ignores an RD stall and an RD
       choice on ``pipe_adv_back`` instead of ``rd_load`` failed all four
       runs of ``tb_vnu`` at ``forward_select_a`` and at ``sc_q``. A WB
       choice without ``sc_valid`` passed them and is equivalent, for the
       reason above.
     - ``tb_vnu`` (the seven directed forward patterns, each required, and
       the random jobs), ``forward_select_a`` in ``chv_vnu_sva``
   * - B2
     - Variables that repeat across the forward. When rows k, k + 1 and
       k + 2 of different layers all hold v, row k + 1 takes v from row k
       in WB and sets the pending bit again, and row k + 2 stalls until row
       k + 1 is in WB. A row that reads v therefore never advances while
       the SC row holds v, so the forward always carries the newest write.
       Back-to-back rows of one layer can share a bank but never a
       variable, and the lane's row compare keeps them apart, as rows 5 and
       6 of the directed job of ``tb_vnu`` do for bank 5.
     - none
     - The pending rules are unchanged.
     - ``tb_vnu``, ``layer_hazard``, ``back_to_back``, ``random_plain``
   * - B3
     - h(v) through the forward. The RD lane takes the sign of the new
       posterior as its previous hard decision only when the WB lane is the
       variable's last occurrence, and the stored h otherwise, as the bank
       select did before.
     - none
     - A copy that forwards h from every WB lane failed all four runs of
       ``tb_vnu`` at ``pa_prev_hd``.
     - ``tb_vnu`` (pattern "h at a last occurrence"), ``late_flip_r1``
   * - B4
     - First row of a sweep. Its row is held in WB until the decision, and
       the row behind it in RD (with W = 1 the same row of the next sweep)
       takes the held row's new posterior in the release cycle, when both
       advance on one edge. ``pipe_adv_back`` is left out of the forward
       safely, because RD never advances during a hold. A decision that
       ends the job keeps the hold and drops both rows.
     - none
     - Same behaviour as the bypass.
     - ``tb_vnu`` (patterns through a hold, stall then hold, hold then
       stall, one-row tables), ``back_to_back``
   * - B5
     - Restores and forced priors. A restored lane takes the snapshot in
       place of the forward, and a forced lane applies its step to the
       forwarded posterior, in the order of ``510f29f``. A restored lane is
       a first occurrence in the first sweep of a run, which starts behind
       a dropped pipeline, so no WB row can hold its variable and the order
       is never exercised at the top level. ``tb_vnu`` forces variables in
       any sweep, so forced lanes meet the forward there.
     - none
     - The order is kept although no case reaches it for restores.
     - ``restored_from_snapshot_a`` in ``chv_vnu_sva`` and
       ``search_reset_restore`` for restores, the forced counts of
       ``tb_vnu``
   * - B6
     - Reset and unknown start. ``rd_forward_hit_reg`` and
       ``rd_forward_lane_reg`` are not reset, like the other stage data.
       Every row passes RD before it reaches WB, so whenever ``wb_valid`` is
       set the select was computed from loaded registers.
     - none
     - Nothing relies on an initial value.
     - ``back_to_back`` and ``search_reset_restore`` with a random start
   * - K1
     - Commit time, recomputed from the RTL. With ``start`` in cycle s the
       pass is in ``PASS_DIMS`` at s + 1 and issues row 0 at s + 2. Row r
       is in stage A from s + 3 + F(r - 1) to s + 2 + F(r) and in S at
       s + 5 + F(r), so a row fault ends the pass at s + 6 + F(r). After the
       last forward row the pass drains by s + 7 + F, where the totals are
       decided, and a passing table issues W backward rows and drains by
       s + 13 + F + W. The durations are those of the interface
       specification. Eleven tables were worked by hand, among them the
       smallest table (15 cycles), a single idle row (8), and the largest
       table of ``M_MAX`` checks in full rows after ``W_MAX - M_MAX / CPW``
       idle rows (1,421 cycles in the small build and 2,573 in the large
       build, against the bounds of 1,548 and 2,700), and the same table
       with a repeat in its last descriptor (902 and 2,246). A row fault
       stays within the bound, because the rows before it hold at most M
       descriptors and r idle rows.
     - none
     - The RTL, the specification and both testbenches agree.
     - ``tb_code_check`` (commit time of every commit, directed tables
       compared with the hand-worked times), ``commit_rules`` (commit
       interrupt T + 3 cycles after the commit write)
   * - K2
     - First repeat inside one row and across rows. The seen bit of a
       descriptor is read in its own cycle and set at its end, so a later
       descriptor of the same row and every later row see it. The repeat
       index is frozen at the first repeat. A copy whose index follows
       the walk past the first repeat passed small seed 1 of the test
       list, because its random tables seldom hold a repeat with two
       descriptors behind it.
     - low
     - Directed tables put the first repeat inside a row with two
       descriptors behind it, behind an idle row, and in the last
       descriptor of a full row. The copy now fails all four runs.
     - ``tb_code_check`` (directed tables)
   * - K3
     - Repeat ranked with other faults. A weight fault later in the row of
       a repeat comes first, as does a range fault in an earlier row, and a
       repeat ranks above a variable range fault of its own row. A copy that
       ranks the repeat below the variable and bank faults passed three of
       the four runs of the test list, since two faults in one row are
       rare in the random tables.
     - low
     - One directed table for each of the three orders. The copy now
       fails all four runs, as do copies that set a seen bit only while a
       row is held and that walk one descriptor past the last valid one.
     - ``tb_code_check`` (directed tables)
   * - K4
     - Table write or read during the walk. A held row relies on the table
       memory keeping its read data. The memory is enabled by a table
       write, which is refused while the code is checking, by a check read,
       which is not issued while A holds, and by a sweep read, which cannot
       occur while a check pass runs. A write in the cycle of the commit
       request lands before the first read at s + 2.
     - none
     - The memory is idle during every hold. No checker states this
       directly, but ``table_write_free`` and ``sweep_read_alone`` imply
       it.
     - ``commit_rules`` (table write during the check pass answered with
       ``SLVERR``, jobs decoded after the commit), ``table_write_free`` and
       ``sweep_read_alone`` in ``chv_code_sva``
   * - K5
     - Reset during a commit, idle rows and W = 1. A reset clears the walk
       registers and the stage valids, and the seen bits are cleared in
       ``PASS_DIMS`` before any row reads them, so a commit after a cut
       one sees no repeat from it. An idle row takes one cycle and reads
       no seen bit.
     - none
     - Nothing is left from the cut commit.
     - ``tb_code_check`` (resets within random commits, a commit after a
       reset within the largest table, one-row tables)
   * - K6
     - Handover without ``res_ready``. Only ``chv_bt`` offers a result, in
       ``ST_RESULT``, and the formatter is busy only from that offer to the
       last beat. ``chv_bt`` leaves ``ST_SEND`` on ``result_done``, one
       cycle after the last beat, when ``busy_reg`` is already clear, and
       reaches ``ST_RESULT`` again only through a new job start, so the
       formatter is free at every offer.
     - none
     - The removed arm was unreachable.
     - ``no_handover_while_busy`` in ``chv_synd_sva``,
       ``res_valid_one_cycle`` in ``chv_bt_sva``, every top-level test

Sliding-window manager
----------------------

The manager's architecture was reviewed before its design by a reviewer who
had no part in it and was given the requirements, the plan and the decoder's
job interface. Each finding below was checked against the plan, fixed in the
architecture and carried into the manager's interface specification. The
tests are those of the manager's testbench (kind ``win`` in
``dv/tests/testlist.txt``), run in both builds.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 32 23

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - WM1
     - Window 0's job is rejected at submit, so its packet stays presented
       after beat 0. The rejected result commits a zero update and frees
       slot t0, the intake refills it with round t0 + 64, and the next
       submit lets the decoder drain the held packet, whose remaining beats
       were built from the refilled slot and whose boundary capture
       overwrote the reference. After a stop and a start the window numbers
       restarted and the held packet (tag 0) paired with the new stream's
       job 0.
     - high
     - The boundary has its own register and the reference changes only
       at a commit. Once a window's job is dead, the rest of its packet is
       sent as zero beats with no ring read and no capture. The window
       counter runs on across streams and is cleared only by reset. Every
       submit that gets ``OKAY`` is followed by its packet in window order.
     - ``wm1`` (rejected submit with the ring full and the intake stalled,
       further windows, a stop and a start, every packet against the model,
       the drained packet counted by the responder), ``random``
   * - WM2
     - W = 3, C = 1, a data error on qubit q in round 5, and window 5 times
       out. The build had already set the reference to raw(5), so window 6
       saw no trace of q and the frame lacked q to the end of the stream. A
       submit error left the reference unchanged, so two kinds of failure
       behaved differently.
     - medium
     - A failed window of any kind commits a zero update and leaves the
       reference unchanged, so the next window's first round holds the
       failed rounds' events folded into one round.
     - ``wm2`` (timeout, rejected, no-correction, wrong-length and
       submit-error windows with a known data error in the failed rounds;
       the frame holds it after the next window)
   * - WM3
     - With the first round as the reference, a measurement error on a
       check that lies in a row dependency of H leaves an event at window
       1's lower edge that no set of data columns explains. The decoder
       explains it with three measurement errors, commits the boundary bit,
       and the false event moves into every later window.
     - medium
     - The window matrix gives round 0 one single-check column per check
       (a measurement error before the window, kind none in the map).
     - ``wm3`` (a measurement error at the first round and at a commit
       boundary, both reference modes), the system test
   * - WM4
     - The manager is reset while a packet is half sent and the decoder is
       not. The next stream's packet is appended to the old one, the old
       job is rejected, the new one never gets its syndrome and, with the
       timeout off, the pair hangs. A reset of the decoder alone makes a
       stop wait for a result that never comes.
     - medium
     - The manager and the decoder share one reset. The result timeout
       cannot be turned off, and a stop waits at most that long. The
       specification says what a reset of either alone can do.
     - ``wm4`` (reset in mid-packet and in mid-result, then a new stream
       against the model; a responder that never answers, with a stop and
       with traffic), ``resets``
   * - WM5
     - m = 72 and W = 3 take 6 ring reads for 4 syndrome beats, m = 136 and
       W = 15 take 45 reads for 32 beats, and the commit header needs 94
       bits. A bound built on ``ceil(W m / 64)`` reads and a one-beat
       header fails.
     - low
     - The bound counts ``W ceil(m / 64)`` read cycles and a two-beat
       commit header.
     - ``wm5`` (m just above a multiple of 64 at the build's limits), the
       cycle bound of every window in the testbench and in
       ``chv_win_top_sva``

Review of the syndrome time-out and the stop rule
-------------------------------------------------

The syndrome time-out of the decoder now counts only cycles in which a
syndrome buffer is free (``6c2efab``), and the manager's stop takes effect
only when the stream runs in the perform cycle of the ``STOP`` write and has
not ended by cycle p (``5eb9799``, ``d4de43b``). Both were reviewed by a
reviewer who had no part in them. The reviewer read the changed RTL, the
checkers of the manager and the Pairing syndromes with jobs and Stop
sections, worked the cases below cycle by cycle, and ran a unit simulation of
``chv_synd_intake`` with the limit raised and lowered while a job waits. No
RTL fault was found. The four findings were in the specifications and were
fixed there.

.. list-table::
   :header-rows: 1
   :widths: 5 32 8 32 23

   * - Case
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - T1
     - ``SYND_TIMEOUT`` is 0 when a lone job is submitted and is written to
       1 after 300 cycles, or lowered from 3 to 2 after 600. The
       specification named the 256 T-th counted cycle as the rejection
       cycle, which has passed, so a model waits forever. The intake rejects
       the job in the first counted cycle after the write.
     - medium
     - The specification states that cycles count while the limit is zero,
       that a write applies from the cycle after its perform cycle, and that
       the job is rejected in the first counted cycle at which its count has
       reached the limit.
     - ``synd_timeout_change`` (raised from zero, lowered past and short of
       the count, raised in time and too late)
   * - T2
     - Job A decodes in buffer 0, job B has its whole syndrome in buffer 1
       and is aborted, job C waits. A model that frees B's buffer when B's
       decoding would end has C counting and ``s_axis_tready`` high. The
       intake keeps the buffer until B's result header, and frees the
       buffer of a length fault only after ``TLAST``.
     - medium
     - The specification gives the cycles by port events: a buffer is held
       from the cycle after the first beat and freed in the cycle in which
       the job's result header is first valid, or in the cycle after
       ``TLAST`` for a length fault or an abort while the packet loads.
     - ``synd_timeout_held``, ``synd_timeout_change`` (release at the header
       of a decoded and of an aborted job, after ``TLAST`` of an early, a
       late and an aborted packet)
   * - T3
     - An ``ABORT`` of a waiting job performed in the cycle in which its
       time-out fires. The job completes rejected with ``SYND_TIMEOUT``,
       which the Abort section did not foresee.
     - low
     - A row of the requests that meet gives the outcome.
     - ``synd_timeout_change``
   * - T4
     - The Stop section asked for the running state in cycle p, where the
       state already reads stopping when the stop takes effect. Read
       literally, no stop ever takes effect.
     - low
     - The section says the stream must not have ended by cycle p, which a
       ``STOP`` performed in the cycle of the final packet's last beat or of
       the empty end packet's does not meet.
     - ``stop_at_final`` (perform cycles from four before to two after the
       last beat of a final and of an empty end packet, and round the first
       running cycle)
