Chivilcoy-BP verification plan
==============================

The top-level testbench drives ``chv_top`` through its four bus ports and
compares every result packet with a bit-exact transaction-level model. The
model is written from the interface specification alone and predicts every
header field and every correction word. The unit testbenches of the
individual units are described with those units.

Testbench
---------

The testbench is class-based SystemVerilog without UVM. It runs in the team
simulator and in Verilator 5.052, in both builds. The large build is the
default and the small build is selected by ``CHV_SMALL`` on the compile line.
The file list ``dv/tb/tb_top.f`` holds only testbench files, and the RTL file
list of the build is added in front of it.

==========================  ==================================================
File                        Contents
==========================  ==================================================
``dv/tb/chv_if.sv``         port interfaces and the cycle counter
``dv/tb/chv_tb_pkg.sv``     build constants and the classes below
``dv/tb/chv_code.svh``      edge table, its memory image and the check pass
``dv/tb/chv_model.svh``     decoder and search model, check-node helper
``dv/tb/chv_gen.svh``       random tables, priors and syndromes
``dv/tb/chv_selftest.svh``  model self-test
``dv/tb/chv_drivers.svh``   bus drivers, syndrome source and result sink
``dv/tb/chv_env.svh``       host sequences, monitor, scoreboard, coverage
``dv/tb/chv_tests.svh``     the tests
``dv/tb/tb_top.sv``         clock, reset, ``chv_top``, test selection
``dv/sva/chv_top_sva.sv``   port assertions, bound to ``chv_top``
==========================  ==================================================

A test is selected with ``+TEST=<name>`` and seeded with ``+SEED=<n>``. Every
test runs under a watchdog of ``+TIMEOUT=<cycles>`` (4,000,000 by default),
and a hang is reported as an error. A passing run ends with ``TEST PASSED``.
A failing run prints one ``ERROR`` line per finding, then ``TEST FAILED``,
and exits through ``$fatal``.

``make test`` runs ``dv/tests/testlist.txt`` in the team simulator, and
``SIM=verilator`` selects Verilator. Expected failures are named in
``dv/tests/known_issues.txt``.

The clock period in simulation is 16 ns. All timing checks are counted in
clock cycles at the ports, so the period has no effect on the results.

Drivers
~~~~~~~

Every driver inserts random idle cycles under the control of the test.

====================  ========================================================
Driver                Behaviour
====================  ========================================================
register master       one AXI4-Lite transaction at a time, address and data
                      channels started independently, random ``BREADY`` and
                      ``RREADY`` delay
memory master         INCR bursts of 8-byte beats, random ``WVALID`` gaps,
                      rows written whole or in pieces, single beats sometimes
                      written twice with complementary strobes
syndrome source       one packet per job, tag and bit count on ``TUSER``,
                      random ``TVALID`` gaps, random upper ``TUSER`` bits on
                      beats other than the last
result sink           random ``TREADY`` with a stall probability per test
====================  ========================================================

Priors are written with random values in bits [7:6], and -31 is sometimes
written as -32, so the model reads every prior through the same conversion
as the block. A prior buffer is never written while a queued or running job
uses it.

Reference model
---------------

``chv_model`` decodes one job from the committed table, the job settings,
the priors and the syndrome. It follows the steps of the specification
section "Decoding" in table order: the check-node update of steps 1 to 6 with
saturation and normalization, fast and exact parities, late flips,
unsatisfied-touch bits, flip histories, U and X, the stop rule with the
parity-only pass, the job-wide minimum and best hard decision. The
backtracking search is modelled with its levels, candidate ranking by count,
LFSR key and index, forcing, push, pop, budget and forced-path exclusion.

``chv_code::check_pass`` reports the first fault of a table with its row and
index in the order of the specification section "Check pass".

Unit testbenches can call ``chv_model::check_update``, which performs one
check-node update for one check from its posteriors, stored state,
syndrome bit and normalization code, and returns the new posteriors, the new
state and the fast parity.

Scoreboard
----------

The scoreboard keeps the submitted jobs in submission order. A refused
submit creates no entry, and every result packet must match the oldest
entry. The checks below are made on every packet.

=========================  ====================================================
Check                      Rule
=========================  ====================================================
fields                     status, error code, correction bit, iterations,
                           trials, best U, sweeps and every correction word
                           equal to the model
syndrome                   on success, H e equals the syndrome, computed from
                           the table without the model
framing                    ``TUSER`` equal to the header tag on every beat,
                           beat 1 bits [63:24] zero, ``ceil(N/64)``
                           correction beats, bits at or above N zero
order                      one packet per job, in submission order, none
                           after a refused submit
cycle bound                the bound of the specification section "Cycle
                           bound", from the latest of the submit, the last
                           syndrome beat and the previous result's last beat,
                           less the cycles with ``m_axis`` stalled
counters                   ``CNT_JOBS`` and ``CNT_FAILED`` equal to the jobs
                           and failures of a case, ``PERF_SWEEPS`` equal to
                           the sum of the jobs' sweeps, ``PERF_SLOTS`` equal
                           to that sum times the edge count
abort                      the header of a job aborted while decoding within
                           ``2 * IC`` cycles of the ``ABORT`` write
=========================  ====================================================

The submit cycle is the cycle in which the later of the address and data
handshakes of the ``JOB_SUBMIT`` write took place. The cycle bound uses the
trial budget and trial iterations as written, also when the search is off.
Jobs that are rejected with ``SYND_MISSING`` and jobs aborted while waiting
are not held to the bound, because the bound gives no start for a job that
waits for a syndrome that never comes.

Port assertions
---------------

``chv_top_sva`` is bound to every instance of ``chv_top``. The assertions use
only ``|->``, ``|=>``, ``$stable`` and ``disable iff``, and every failure is
counted and reported by ``tb_top``.

=====================  ========================================================
Group                  Property
=====================  ========================================================
reset                  every ready and valid output and ``irq`` low at the
                       edge after any cycle with ``rst_n`` low
stability              on every channel of the three buses, valid held and
                       payload stable until the transfer
responses              an AXI4-Lite response only after an accepted request,
                       an AXI4 write response only after ``WLAST`` with the
                       burst's ID, read beats zero with ``SLVERR``, ``RLAST``
                       on beat ``ARLEN+1``
one burst              ``s_axi_awready`` low while a write burst is open
result framing         no ``TLAST`` on header beat 0, ``TLAST`` on beat 1
                       exactly when no correction follows, tag held through
                       the packet, ``ceil(N/64)`` correction beats
=====================  ========================================================

The assertion file takes N from the ``CODE_N`` value at the last
``CODE_COMMIT`` write it saw on the register port. A commit request that the
block refuses therefore changes the length it expects, and tests must not
issue a refused commit while results are pending.

Tests
-----

Every test runs in both builds. The large build uses about half the jobs of
the small build.

======================  ======================================================
Test                    Purpose
======================  ======================================================
``model_selftest``      model alone: check-pass faults on hand-made tables,
                        normalization values, LFSR period 65535, the
                        check-node update against an independent form, and
                        decoding invariants on random codes (success implies
                        H e = s, a zero syndrome with nonnegative priors ends
                        in one sweep, trials within the budget)
``smoke``               one small code, four jobs
``zero_syndrome``       zero syndromes and nonnegative priors
``saturated_erasures``  erased priors (0) next to saturated priors
``backpressure``        ``m_axis`` stalled 80 % of the time while corrections
                        are sent and the next job finishes
``back_to_back``        jobs back to back on both prior buffers, with prior
                        and syndrome loads overlapping decoding
``layer_hazard``        one row per layer and adjacent rows sharing variables
``late_flip_r1``        two-row table at iteration limit 1 where the sweep's
                        only unsatisfied evidence is a late flip and the
                        final hard decision satisfies the syndrome, which
                        must end as success in one iteration
``late_flip_r2``        two-row table where every check is satisfied at its
                        update but a late flip breaks one, which must not end
                        as success for that sweep
``random_plain``        random codes and jobs, search off, random delays on
                        every port
``reset_traffic``       reset in mid-traffic, then accesses on every port
                        from the first cycle after reset and jobs that must
                        match the model
``errors_basic``        register map, every commit fault, not committed,
                        settings out of range, a submit into a full queue,
                        short, long and miscounted syndrome packets, a stray
                        tag, a packet for a younger job, an abort of a
                        waiting job, a syndrome timeout, completion records,
                        interrupt bits and ``irq``, table and prior writes
                        and a commit request while a job waits, unsupported
                        bursts
``abort_decoding``      aborts at random points of long jobs, compared with
                        the model stopped at the sweep that the header
                        reports
``window_r10``          a two-round bivariate-bicycle window, lane
                        utilization target
``cases_plain``         every job of a case file, search off, results file
                        and failure-rate target
``search_random``       random codes with the search on
======================  ======================================================

Tests that turn the search on stay out of the test list until the RTL runs
the search.

The two late-flip tests find their table by drawing random two-row tables
with one check per row and asking the model for the wanted case, so the
table is the smallest that the rules allow and the expected result comes
from the model.

``cases_plain`` and ``window_r10`` read ``dv/tests/cases/<case>/``, selected
with ``+CASE=<case>`` and ``+LABELS=<label>,...``. ``+MAX_JOBS=<n>`` limits
the jobs of each file. ``cases_plain`` writes
``build/results/<case>_<label>_<build>.txt``, one line per job::

   res <k> <status> <sweeps> <correction words>

The status is the header code in decimal and the correction is given as
``ceil(N/64)`` words of 16 hex digits, word w bit b being variable 64w+b.

Targets
-------

The target tests print each measured figure and end with a list headed
``TARGET MISSES``, or ``TARGET MISSES: none``. A missed target does not fail
the test.

=======================  =====================================================
Target                   Measurement
=======================  =====================================================
lane utilization         ``PERF_SLOTS / (LANES * PERF_CYCLES)`` over the
                         jobs of a bivariate-bicycle case of two rounds or
                         more, at least 0.75
cycle bound              every job within the bound
failure-rate ratio       hardware over floating-point syndrome failure rate,
                         at most 1.25, computed by ``dv/py/fp_rate.py`` from
                         the jobs file and the results file
=======================  =====================================================

Coverage
--------

Covergroups are sampled with ``sample()`` functions and use plain crosses
only. Each run also prints its own hit counts as ``cover`` lines, which are
the record that the test reports use.

=====================  ========================================================
Cover point            Bins
=====================  ========================================================
job outcome            status crossed with error code
iterations             0, 1, 2 to 3, 4 to 7, 8 to 15, 16 and more
normalization          each of the four codes
backpressure           a correction stalled by ``m_axis_tready``, crossed
                       with status
syndrome packet        paired, drained, missing, length, crossed with length
                       in beats
commit                 clean or each fault code
=====================  ========================================================

Interpretations
---------------

The model takes the readings below where the specification leaves room.

* Within a row the check pass runs the fault checks in the order of the
  fault table, each over the whole row, so a weight fault in descriptor 2 is
  reported before a gap at descriptor 1.
* ``ROW_OVERFLOW`` for too many slots is reported at the first descriptor at
  which the running sum of weights exceeds ``LANES``.
* The first cycle after reset is the cycle in which ``rst_n`` is first high,
  which ends at the first edge that samples it high.
* The checks per row (``CPW``) are 16 in the large build and 4 in the small
  build. The shared header does not carry them, so the testbench sets them
  itself.

Formal proofs
-------------

The job queue of ``chv_regs_q`` and the search controller
``chv_bt_search`` are proved with SymbiYosys in the small build. Each proof
has a harness module in ``formal/`` that instantiates the unit, leaves every
input free within the assumptions listed below and holds the properties.
Yosys accepts no SVA sequences or implications, so every assumption and
property is a clocked ``assert property`` (or ``assume property``) of one
expression, written as ``!A || B`` where an implication is meant. The
harnesses read internal registers of the unit by hierarchical name. The
reader refuses a variable index into a memory of another module, so each
queue slot is copied into the harness with a constant index. In both
harnesses ``rst_n`` is low in the first cycle and free afterwards.

``make formal`` runs four tasks for each proof and fails unless every task
passes. A failed assertion, a failed induction step, an unreached cover
statement, a time-out (240 s per task) and a missing tool are all failures.

=========  ==================  ==============  ===============================
Task       Engine              Depth           Purpose
=========  ==================  ==============  ===============================
``prove``  smtbmc with Yices   8               unbounded proof by k-induction
``pdr``    ABC ``pdr``         unbounded       second unbounded proof, which
                                               finds its own invariants
``bmc``    ABC ``bmc3``        24 (queue),     counterexample trace for a
                               32 (search)     fault deeper than the
                                               induction depth
``cover``  smtbmc with Yices   24 (queue),     every cover statement reached
                               40 (search)
=========  ==================  ==============  ===============================

Job queue
~~~~~~~~~

The register port, the commit inputs, the result inputs and the performance
inputs are free. The assumptions are:

* the AXI4-Lite master keeps ``AWVALID``, ``WVALID`` and ``ARVALID`` high
  with a stable address, data and strobe until the handshake, and drives
  them low during reset,
* ``run_active`` is high from the cycle after ``job_start`` to the cycle of
  ``result_done``,
* ``job_start`` only while ``jobq_valid`` is high and ``run_active`` is low,
* ``result_done`` and ``run_decoding`` only while ``run_active`` is high.

One submit is followed. A free input ``watch_pick`` selects the submit in
any cycle in which ``jobq_push`` is high, and the harness records its slot,
its tag, the settings and submit error written into the slot, and the number
of older jobs still queued. Each pop while the job waits lowers that number
by one. After the job is popped the harness notes whether its slot has been
filled again.

==============================  ==============================================
Property                        Statement
==============================  ==============================================
``count_at_most_depth``         the queue count never exceeds 4, which also
                                rules out an underflow wrapping to 7
``count_matches_pointers``      tail minus head (modulo 4) equals the count
                                (modulo 4)
``valid_when_not_empty``        ``jobq_valid`` is high exactly when the count
                                is not zero
``no_push_when_full``           ``jobq_push`` never occurs with 4 jobs queued
``push_at_tail``                ``jobq_push_slot`` is the head slot plus the
                                count
``watch_inside_queue``          the followed job has fewer older jobs than the
                                count
``watch_slot_from_head``        its slot is the head slot plus the number of
                                older jobs
``watch_not_overwritten``       no push writes its slot while it waits
``watch_entry_kept``            the tag, settings and error code in its slot
                                equal the recorded ones while it waits
``older_jobs_first``            its slot is not at the head while older jobs
                                remain
``watch_presented``             with no older job left, it is at the head with
                                ``jobq_valid`` high and every ``jobq_head_*``
                                field equal to the recorded value
``watch_popped_once``           after its pop, its slot is never at the head
                                again until the slot is filled by a new submit
``popped_slot_free``            after its pop, its slot lies outside the
                                queued range until the slot is filled again
``abort_flag_named``            its aborted flag is set only after an
                                ``ABORT`` write naming its tag
``deferred_abort_named``        a deferred abort with its tag implies that the
                                ``ABORT`` write was seen
==============================  ==============================================

The covers reach a pop of a job without submit error, the followed job as
the youngest of a full queue, an aborted job at the head and a refilled slot
at the head.

Search controller
~~~~~~~~~~~~~~~~~

The harness uses ``SNAPSHOTS`` 2. The assumptions are:

* depth is 1 to 2 and the budget is 1 to 8, and both change only in the
  cycle of ``job_start`` or the cycle after it,
* ``save_en`` only with ``save_level`` below 2, ``save_count`` at most 4 and
  ``saves_done`` low,
* ``search_begin`` at most once between two job starts,
* ``trial_end`` only between ``trial_go`` and the end of that trial.

``stop``, ``trial_best``, ``begin_u``, ``trial_best_u`` and ``save_var``
are free.
``saves_done`` and ``trial_end`` are not forced to arrive, so the time
spent waiting for them is not bounded by the proof.

==============================  ==============================================
Property                        Statement
==============================  ==============================================
``trials_match_starts``         ``trials`` equals the number of ``trial_go``
                                pulses since the job start
``trials_within_budget``        that number never exceeds the budget
``start_below_budget``          ``trial_go`` occurs only while the number is
                                below the budget
``one_outcome``                 ``trial_go`` and ``search_over`` are never
                                high together
``decision_within_levels``      a decision (pop state with ``stop`` low) ends
                                with ``trial_go`` or ``search_over`` within
                                2 cycles, one pop per level
``nothing_after_over``          after ``search_over`` no further ``trial_go``
                                or ``search_over`` occurs in the job
``over_needs_begin``            neither occurs before ``search_begin``
``level_below_depth``           ``level`` is always below the depth
``busy_only_in_search``         the controller leaves idle only between
                                ``search_begin`` and ``search_over``
``running_only_in_trial``       the run state matches the harness view of a
                                trial in progress
``pops_left``                   in the pop state the level plus the pops
                                already made is below 2
``push_has_room``               a pending push always has room below the
                                depth
==============================  ==============================================

Together these give the termination bound. Every trial is counted, no trial
starts once the budget is spent, and every decision ends within one cycle
per level. The search therefore reaches ``search_over`` and the idle state
after at most budget trials, provided that every trial ends and the list
saves complete. The covers reach a search that spends a budget of 8, a
search that ends with level 0 exhausted before the budget and a trial at
level 1.

Results
~~~~~~~

=================  =========  ===========  ========
Proof              Task       Result       Time (s)
=================  =========  ===========  ========
job queue          prove      pass         4
job queue          pdr        pass         29
job queue          bmc        pass         11
job queue          cover      all reached  2
search controller  prove      pass         < 1
search controller  pdr        pass         < 1
search controller  bmc        pass         < 1
search controller  cover      all reached  11
=================  =========  ===========  ========

All eight tasks take about 65 s on two cores.

Each property set was checked against hand-made faults in a copy of the
unit. The ``bmc`` task found every one: a head that does not advance, a push
into a full queue, a count that misses a simultaneous push and pop, a slot
overwritten by a register write, a corrupted seed, an abort marking the
wrong slot, an off-by-one budget test, a trial start that ignores the
budget, a pop that does not lower the level, a push without room, a missing
end on a spent budget and a trial that is not counted.
