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
       hard decisions, and a parity-only pass follows a last sweep with a
       late flip. The floating-point reference tests H e = s after every
       sweep.
     - ``late_flip_r1``, ``random_plain``, ``cases_plain``
   * - R2
     - Every check is satisfied at its update but a late flip breaks one. U
       was 0, so no trial could lower it and the candidate list was empty.
     - high
     - U counts checks unsatisfied at their update plus late flips, and a
       late flip marks its variable as touching an unsatisfied check.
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
     - ``commit_rules``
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
     - None. U stays an upper bound on the unsatisfied count that is zero
       only for a satisfying sweep. The case is open and listed as a known
       issue.
     - none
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
