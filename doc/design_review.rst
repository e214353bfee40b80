Design review findings
======================

The architecture was reviewed before design work by reviewers who had no part
in it. Each finding below is a failing case worked through the plan, the fix
taken into the architecture and the specification, and the test or run that
covers it. Tests are named by their ``+TEST`` value in
``dv/tests/testlist.txt``. A finding whose test is not yet in the regular
list is marked as open, and the known-issues list of the README carries it.

First review
------------

=====  ==========================================  ========  ===========================================  ===============================
Case   Failing case                                Severity  Fix                                          Covered by
=====  ==========================================  ========  ===========================================  ===============================
R1     Layer 0 leaves a check unsatisfied, a       high      Exact stop rule: sweep k+1 evaluates every   ``late_flip_r1``,
       later layer flips a variable of it and the            check on sweep k's final hard decisions,     ``random_plain``
       final decision satisfies every check. A               and one parity-only pass follows a last
       proxy stop rule ran on and, at the                    sweep with a late flip. The floating-point
       iteration limit, flagged a valid                      reference tests H e = s after every sweep.
       correction invalid.
R2     Every check is satisfied at its update but  high      U counts checks unsatisfied at their update  ``late_flip_r2``; the search part
       a late flip breaks one. U was 0, so no                plus late flips, and a late flip marks its   is open until the search lands
       trial could lower it and the candidate                variable as touching an unsatisfied check.
       list was empty.
R3     Six strong oscillators end in one row; a    medium    Exact pipelined K-best over every offer of   open, with the search
       per-row cap of four offers kept weak                  the sweep, one full row per cycle.
       candidates instead.
R4     A budget-exhausting job at N = 4096 ran     high      IC is the longest sweep with a fixed         cycle bound checked on every job
       past the bound: the result packet and                 boundary slot, RC holds initialization, the  of every test; deep pops open
       trial transitions were not counted.                   parity-only pass and the result packet.      with the search
R5     A table rewritten after commit ran with     high      Accepted table writes clear the committed    ``errors_basic`` (rewrite after
       stale flags and dimensions and reported               state, commit is refused while jobs are      commit, write during the pass)
       false success.                                        queued or running, table writes are refused
                                                             during the check pass.
R6     A reset in mid-packet turned the packet's   high      Job tag on s_axis TUSER, the waiting job     ``reset_traffic``
       tail into the next job's syndrome.                    accepts only its own tag, other packets are
                                                             drained.
R7     A syndrome packet that never arrives hung   medium    Abort ends a waiting or initializing job at  open, abort tests land with the
       the block, because abort acted only at                once; its packet is drained by tag.          interface work
       sweep boundaries.
R8     In the small build at depth 2 a capture     high      Capture only into an existing slot below     open, with the search
       went to slot 2, which wrapped onto slot 0,            the depth; capture posteriors before the
       and a first trial captured its own forced             forced adjustment.
       posterior.
R9     455 weight-9 checks in the small build      high      W_MAX is 512 in the small build and 320 in   open, worst-packing tables land
       need 455 rows, more than the 256 planned.             the large build.                             with the interface work
R10    A 2-round [[144,12,12]] window has 18       medium    Sweeps issue back to back inside plain BP    ``window_r10`` (utilization from
       rows at 64 lanes; a drain at every sweep              and trials, with a one-cycle hold of the     the performance counters)
       boundary cut utilization to about 75%.                next sweep's first write-back.
=====  ==========================================  ========  ===========================================  ===============================

Second review
-------------

=====  ==========================================  ========  ===========================================  ===============================
Case   Failing case                                Severity  Fix                                          Covered by
=====  ==========================================  ========  ===========================================  ===============================
S1     A lost syndrome packet made every later     high      A packet whose tag matches a younger         ``errors_basic`` (younger tag,
       job drain its own packet and hang, and a              waiting job rejects the older waiting jobs   lost TLAST); the timeout is
       lost TLAST did the same.                              with ``SYND_MISSING``. A programmable        open
                                                             timeout rejects a job whose packet never
                                                             comes.
S2     A window missing a whole round still had    high      The last beat carries the bit count on       ``errors_basic`` (bit count)
       the right number of beats and decoded                 TUSER, which must equal M.
       to a wrong success.
S3     U counts a check fixed by a later late      medium    None yet. U stays an upper bound that is     open, listed as a known issue
       flip twice, so a better sweep may not be              zero only for a satisfying sweep.
       captured or returned.
S4     A packet arriving before its job's submit   high      TREADY stays low at a packet boundary while  ``errors_basic``
       was drained and the job hung.                         no job waits for a syndrome.
S5     An abort landing just after its job         medium    The abort write carries the job's tag and    open, abort tests land with the
       finished killed the next job.                         acts only on a job with that tag.            interface work
=====  ==========================================  ========  ===========================================  ===============================
