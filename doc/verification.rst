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

============================  ================================================
File                          Contents
============================  ================================================
``dv/tb/chv_if.sv``           port interfaces and the cycle counter
``dv/tb/chv_tb_pkg.sv``       build constants and the classes below
``dv/tb/chv_code.svh``        edge table, its memory image and the check pass
``dv/tb/chv_arith.svh``       saturation, normalization, forcing, prior,
                              history count and LFSR functions, the one copy
                              that the model, the unit testbenches and the
                              posterior checker use
``dv/tb/chv_model.svh``       decoder and search model, check-node helper
``dv/tb/chv_restore.svh``     trace of the restore and working-state sweeps and
                              its comparison with the captured base
``dv/tb/chv_gen.svh``         random tables, priors and syndromes
``dv/tb/chv_selftest.svh``    model self-test
``dv/tb/chv_drivers.svh``     bus drivers, syndrome source and result sink
``dv/tb/chv_env.svh``         host sequences, monitor, scoreboard, coverage
``dv/tb/chv_tests.svh``       the tests
``dv/tb/chv_directed_*``      directed tests of the search and the interfaces
``dv/tb/tb_top.sv``           clock, reset, ``chv_top``, test selection
``dv/tb/chv_restore_mon.sv``  monitor of the snapshot and forcing signals,
                              bound to ``chv_top``
``dv/sva/chv_top_sva.sv``     port assertions, bound to ``chv_top``
============================  ================================================

A test is selected with ``+TEST=<name>`` and seeded with ``+SEED=<n>``. Every
test runs under a watchdog of ``+TIMEOUT=<cycles>`` (4,000,000 by default),
and a hang is reported as an error. A passing run ends with ``TEST PASSED``.
A failing run prints one ``ERROR`` line per finding, then ``TEST FAILED``,
and exits through ``$fatal``.

``make test`` runs ``dv/tests/testlist.txt`` in the team simulator, and
``SIM=verilator`` selects Verilator. A line of the list gives the kind
(``top``, ``unit`` or ``py``), the build, the test, the seed, the optional
marker ``start=random`` and plusargs. The simulations run in parallel, one
per core, and the run ends with the line ``N passed, N failed``. Expected
failures are named in ``dv/tests/known_issues.txt``.

Every testbench, checker and proof harness sets ``default_nettype none``
ahead of its first design element and returns it to ``wire`` at its end, so
the setting does not carry into the RTL or the PDK's cell models when they are
read later in the same compilation. The ``.svh`` files hold no directive and
follow the file that includes them. ``make lint`` lints ``dv/tb/tb_top.f``,
``dv/tb/tb_gate.f`` and every ``dv/unit/*.f`` behind the RTL list of each
build, in Verilator with ``IMPLICIT`` made an error and in slang with
``unused-implicit-net`` made an error. The RTL stands in for the netlist under
the gate-level list. An implicit net therefore fails the lint even in a file
that has lost its directive.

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
unsatisfied-touch bits set by the exact parity, flip histories, the
parity-only pass after every phase that ends without success, and the stop
rule that decides each sweep at the next boundary or at the end of the pass.
Every minimum, the best hard decision, the level-0 base and each push use
the exact count X. The backtracking search is modelled with its levels,
candidate ranking by count, LFSR key and index, forcing, push, pop, budget
and forced-path exclusion.

``chv_search_ref`` (in ``chv_selftest.svh``) is a second form of the same job
flow, written as a recursion over the levels. It judges each sweep as soon as
the sweep ends: X from H e + s of the table, the candidates as the variables
of the checks that e leaves unsatisfied, and the keys from the LFSR values
that the next sweep or the pass will hold. It calls the sweep of
``chv_model`` for the check-node updates, the fast parities, the late flips
and the history, and shares none of the decisions, the exact count, the touch
bits or the offers. The model self-test and every directed search test
compare the two on every job.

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
best U                     for every correction that is present (success,
                           invalid, aborted), best U equals the weight of
                           H e + s, computed from the committed table and the
                           syndrome without the model
framing                    ``TUSER`` equal to the header tag on every beat,
                           beat 1 bits [63:24] zero, ``ceil(N/64)``
                           correction beats, bits at or above N zero
order                      one packet per job, in submission order, none
                           after a refused submit
cycle bound                the bound of the specification section "Cycle
                           bound", from the latest of the submit, the last
                           syndrome beat and the previous result's last beat,
                           less the cycles with ``m_axis`` stalled. IC and RC
                           are computed in ``chv_code`` from W, N, ``LANES``
                           and ``SNAPSHOTS``, and the trials started T from
                           the model, not from the header
counters                   ``CNT_JOBS`` and ``CNT_FAILED`` equal to the jobs
                           and failures of a case, ``PERF_SWEEPS`` equal to
                           the sum of the jobs' sweeps, ``PERF_SLOTS`` equal
                           to ``PERF_SWEEPS`` times the edge count,
                           ``PERF_CYCLES`` between W and 2W per sweep
abort                      after an ``ABORT`` write to a decoding job, its
                           header within ``2 * IC`` cycles of the write,
                           whatever its status
restore                    for every trial, the first sweep reads the state
                           of the level's base sweep bit for bit, and the
                           forced lane follows the forcing rule (see
                           `Restore check`_)
restore window             from the issue of the last row of the previous
                           phase's last sweep to the issue of the trial's
                           first row, at most IC cycles
=========================  ====================================================

Restore check
~~~~~~~~~~~~~

``chv_restore_mon`` is bound to ``chv_top`` and samples the interface
signals of the microarchitecture document. Every row that leaves RD opens or
extends the trace of its sweep or parity-only pass, with its issue cycle,
``rd_restore``, ``rd_force_en``, ``force_var``, ``force_prior``,
``rd_snap_cs``, ``rd_snap_post`` and ``rd_r_old``. The same row's ``sc_q``
is taken when SC advances, ``wb_cs_old``, ``wb_post_old`` and ``wb_r_new``
when WB advances, and ``pa_hd_new`` in PA. The monitor follows a row from RD
to WB by the advance enables and reports an error when ``wb_row`` disagrees.
A trace is kept per job and taken by the scoreboard with the job's result
packet. The monitor file sets the default net type to none, so a bind to a
signal that ``chv_top`` no longer has fails to compile instead of reading an
undriven implicit net.

The model records, for every trial it starts, the level's base sweep (the
best plain-BP sweep for level 0, the pushing trial's best sweep for a pushed
level) and the candidate. The state of sweep k is the check-state row and the
first-occurrence posteriors that the next sweep or parity-only pass of the
design reads, which is the data that a capture stores. For trial t the scoreboard checks:

* that the sweep or parity-only pass after the base sweep read its data
  without a restore, so that a capture of it exists,
* on a restore, ``rd_snap_cs`` and ``rd_snap_post`` of every row equal to
  that capture (active lanes, valid descriptors and first-occurrence
  posteriors), and without a restore, that the trial's first sweep is the
  first sweep after the base,
* the data that the trial's first sweep carried to WB equal to the capture,
* the capture equal to the model's base state (check state and posteriors),
* ``force_var`` equal to the model's candidate and ``force_prior`` equal to
  its prior, and the candidate present as a first occurrence in the table,
* ``rd_r_old`` of every active lane decoded from the captured check state,
* ``sc_q`` of every first-occurrence lane equal to ``P - R_old`` in all 9
  bits, where P is the captured posterior and, at the candidate's first
  occurrence, ``sat8(P + f - p)`` with ``f = +31`` when P is negative and
  -31 otherwise,
* ``pa_hd_new`` of every first-occurrence lane equal to the sign of
  ``sat8(Q + R_new)``, with Q as above and the design's ``wb_r_new``,
* the restore window against IC.

Lanes other than the forced one are thus compared bit for bit with the
uninterrupted run, and the forced lane is compared with the forcing rule at
the full width of Q. An unknown bit of ``sc_q`` in a compared lane is an
error. A trial whose first sweep is cut short by an abort is compared only
when the model also started it.

The check counts what it compared and prints the counts at the end of every
test, for example (``search_r2``, seed 1, small build)::

  restore checks: 7 trials, 7 restores run, 7 restores and 14 rows compared, 19 Q lanes (7 forced), 7 windows, worst window 0.929 of IC

A restore is counted as run when row 0 leaves RD with ``rd_restore`` high.
A test in which the design ran a restore but no row was compared fails.

``dv/mutants/restore_faults.sh`` shows that the check fails on a faulty
design. It runs the search tests of the small build on copies of ``rtl/`` in
which ``chv_bt_snap`` uses a memory model of the script instead of
``chv_ram_1p``. The clean copy must pass. Three copies flip one bit of slot
0, row 0: the R sign of lane 0 as it is written (``capture_sign``), the
posterior of lane 0 as it is written (``capture_post``) and the R sign of
lane 0 as it is read (``restore_sign``). In a fourth copy (``forced_post``)
the copy's ``chv_top.v`` gives ``chv_vnu`` the candidate's prior one step off
in the rows where the forced Q is beyond 33 in magnitude. The forced
posterior then moves one step toward zero, while the captured posterior, the
saturated 6-bit message and the sign of the update stay as they were. Each
faulty copy must fail with restore check errors. The script is not part of
``make test``.

The script was run on commit 368172f with its default tests, ``search_r2``
and ``search_random`` (six runs of the small build):

================  ===========  ======================  ====================
Copy              Failed runs  Runs with restore       Forced-lane Q errors
                               check errors
================  ===========  ======================  ====================
``clean``         0            0                       0
``capture_sign``  6            6                       5
``capture_post``  6            6                       6
``restore_sign``  6            6                       5
``forced_post``   6            6                       28
================  ===========  ======================  ====================

The 28 forced-lane Q errors were the only errors of the ``forced_post``
runs, so this fault was seen neither in the result fields nor by the other
restore comparisons. The rule on compared rows was tried once on a copy of
the testbench whose scoreboard never called the restore check. Both
``search_r2`` runs, with 7 and 10 restores, then failed with the error that
no row was compared.

The submit cycle is the cycle in which the later of the address and data
handshakes of the ``JOB_SUBMIT`` write took place. The cycle bound uses the
trial budget and trial iterations as written, also when the search is off.
Jobs that are rejected with ``SYND_MISSING`` or ``SYND_TIMEOUT``, jobs whose
packet runs into the next one and jobs aborted while waiting are not held to
the bound, because the bound gives no start for a job that
waits for a syndrome that never comes.

Port assertions
---------------

``chv_top_sva`` is bound to every instance of ``chv_top``. The assertions use
only ``|->``, ``|=>``, ``$stable`` and ``disable iff``, and every failure is
counted and reported by ``tb_top``. They read the ports and, on the RTL, the
commit request of ``chv_regs_q``, because a refused ``CODE_COMMIT`` answers
``OKAY`` and the correction length must follow only an accepted commit. On a
netlist every ``CODE_COMMIT`` write counts as accepted.

=====================  ========================================================
Group                  Property
=====================  ========================================================
reset                  every ready and valid output and ``irq`` low at the
                       edge after any cycle with ``rst_n`` low; the other
                       properties are disabled up to and including the
                       last edge that samples ``rst_n`` low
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

Check-node unit testbench
-------------------------

``dv/unit/tb_cnu.sv`` drives ``chv_cnu`` alone, playing the run controller,
the decoder and the variable unit. It draws random tables, issues sweeps,
parity-only passes and dropped sweeps with random gaps, stalls and holds,
and keeps its own check state, which it updates in row order when a row
leaves RD. The arithmetic comes from ``dv/tb/chv_arith.svh``. The testbench
compares:

* ``rd_r_old`` on the active lanes of every row that leaves RD, and in every
  lane of a row of the job's first sweep,
* ``wb_r_new`` on the active lanes of every sweep row in WB, and zero on the
  active lanes of invalid descriptors,
* ``wb_cs_old`` on the valid descriptors of every row in WB and on their
  lanes.

Every sweep after the first can hold restore rows, at a rate drawn per job
(0 to 100 %, at least 50 % on tables of up to four rows). A restore row
carries a random snapshot row on ``rd_snap_cs``, with min1n no larger than
min2n and pos inside the check, and the reference takes R_old and the
carried row from it. While no restore row is in RD, ``rd_snap_cs`` carries
random bits, and ``rd_restore`` is random while RD is empty. Restore and normal rows of one row index
follow each other closely on small tables, so same-row writes from WB meet a
restore row at its read in IS, while it waits in DE or RD and in the cycle it
leaves either stage.

A row with fewer than ``CPW`` valid descriptors can carry active lanes of
invalid descriptors past its checks. They are laid out like checks or
scattered with random descriptor and position, and half of the lanes that
take no part in a valid check get a Q of -3 to 3, which would win a compare.
The fields of an invalid descriptor are don't-care in the row format, so
neither the testbench nor ``chv_cnu_sva`` compares them or the R_old that
such a lane decodes from them.

Each case below is counted and printed at the end of a run, and a run that
misses one fails.

==================================  =============================================
Count                               Case
==================================  =============================================
restore rows                        restore rows that left RD
same-row writes at the IS read      a WB write of the row in the cycle a restore
                                    row of that index is read
in DE held, leaving DE              the same while the restore row waits in DE,
                                    and as it leaves DE
in RD held, leaving RD              the same in RD
restore writes forwarded            a restore row's write meets a normal row of
                                    its index in IS, DE or RD
invalid descriptor lanes checked    R_new of such a lane compared with zero
rows laid out, scattered, idle      rows in WB with such lanes, by layout, and
                                    rows without a valid descriptor among them
==================================  =============================================

The test list's seeds and seeds 101 to 120 of both builds (44 runs, ``make
test`` with a test list of these seeds, commit c51c11a) all passed. The fewest
hits of one forwarding case in a run were 3, and the runs compared R_old on
83,192 restore rows and R_new on 1,728,711 lanes of invalid descriptors. The
four runs of the test list also passed in Verilator (``SIM=verilator``).

``dv/mutants/cnu_faults.sh`` runs ``tb_cnu`` on the test list's seeds on
copies of ``rtl/``. The two faults are deliberate test bugs, and each is
applied only to its copy. In ``restore_forward`` the same-row write from WB
is selected ahead of the restore data in RD. In ``invalid_lane`` an active
lane takes part in the compares whatever the valid bit of its descriptor.
The script fails unless the clean copy passes and each faulty copy fails
with testbench errors of its kind. It is not part of ``make test``. Its run
on commit b4e7a9a gave:

===================  ===========  ==========================  ==================
Copy                 Failed runs  Testbench errors            Assertions failed
===================  ===========  ==========================  ==================
``clean``            0 of 4       0                           0
``restore_forward``  4 of 4       1,452 ``rd_r_old`` and 44   143
                                  ``wb_cs_old``, all on
                                  restore rows
``invalid_lane``     4 of 4       120,928 ``wb_r_new`` on     129
                                  lanes of invalid
                                  descriptors
===================  ===========  ==========================  ==================

No error of ``invalid_lane`` fell on a valid check, since a lane of an
invalid descriptor still differs in descriptor index from every lane of a
valid check. The fault shows only in the R_new of the invalid lanes.

Check pass unit testbench
-------------------------

``dv/unit/tb_code_check.sv`` drives ``chv_code_check`` alone and plays the
edge table, which returns a row one cycle after its read. Its model follows
the check pass section of the interface specification and gives the fault
code, row and index of each commit and the first and last occurrence of
every active slot. Each run draws 240 tables, most of 1 to 24 rows and a
quarter of them over at most 2 ``LANES`` variables so that variables
recur, with random layer ends, idle rows, and random contents in idle slots
and invalid descriptors. Tables pass, carry one or two faults of the row
codes (the first in the last six rows half of the time), carry random field
changes, break a
dimension, miss checks, or hold ``E_MAX`` edges or one row more. A repeated
check or a layer repeat is taken from the row before half of the time, and
one table in twelve is cut by a reset within its commit.

The testbench compares:

* the fault code, row and index at ``finish``, and a single ``finish`` per
  commit, with ``busy`` low after it,
* the cycle of ``finish`` against the commit time of the interface
  specification,
* every flag write of a passing table (row, direction, occurrence bits,
  descriptor starts and slot count), the count of flag writes of every
  commit, and the flag writes of the rows before the fault of a failing one,
* ``busy``, ``finish`` and ``flag_wr_en`` low after a reset within a commit.

A run fails unless it saw every fault code, a passing table, a row fault in
the last four rows and one earlier, and a reset within a commit. Seeds 1 to 6
of both builds with 600 tables each passed in the team simulator on commit ``f2466c6``,
and the four runs of the test list passed in the team simulator and in Verilator. Run on
scratch copies of the unit, the testbench failed the check pass of
``70a714a`` (finish two cycles early), mutants m12, m13 and m14, a copy whose
lookups read pass state one cycle old, a copy that marks every active slot
as a first and a last occurrence, and a copy in which a later row fault
overwrites the first.

With the descriptor walk of ``719d8f6``, seeds 1 to 6 of both builds with 600
tables each passed in the team simulator, and the four runs of the test list
passed in it and in Verilator. The testbench failed the check pass of
``510f29f`` (commit time and flag writes), mutants m12, m13 and m14, and
three faults of the walk planted on copies: the repeat index taken from the
current descriptor, a seen bit set only in the last cycle of a row, and a
repeat flag that is not kept over the walk.

Each run ends with eleven directed tables, whose fault and commit time were
worked out by hand from the interface specification and are compared apart
from the model: the smallest table, a single idle row, a first repeat inside
a row with two descriptors behind it, a repeat behind an idle row, a repeat
with a weight fault later in its row, a range fault in the row before a
repeat, a repeat with a variable range fault in its row, a repeat in the last
descriptor of a full row, the largest table (``M_MAX`` checks in full rows
after ``W_MAX - M_MAX / CPW`` idle rows) with and without a repeat in its last
descriptor, and a small table committed after a reset within the largest one.
The random tables alone missed two faults planted on copies in some runs of
the test list: a repeat index that follows the walk past the first repeat,
and a repeat ranked below the variable and bank faults of its row.

Tests
-----

Every test runs in both builds. The large build uses about half the jobs of
the small build.

======================  ======================================================
Test                    Purpose
======================  ======================================================
``model_selftest``      model alone: check-pass faults on hand-made tables,
                        normalization values, LFSR period 65535, the
                        check-node update against an independent form,
                        decoding invariants on random codes (success implies
                        H e = s, best U equal to the weight of H e + s for
                        the returned correction, a zero syndrome with
                        nonnegative priors ends in one sweep, trials within
                        the budget, a plain-BP success unchanged by the
                        search), the recursive form against the model on
                        every job, and a restore with no forced flip that
                        continues the uninterrupted run
``smoke``               one small code, four jobs
``zero_syndrome``       zero syndromes and nonnegative priors
``saturated_erasures``  erased priors (0) next to saturated priors
``backpressure``        ``m_axis`` stalled 80 % of the time while corrections
                        are sent and the next job finishes
``back_to_back``        jobs back to back on both prior buffers, with prior
                        and syndrome loads overlapping decoding
``layer_hazard``        one row per layer and adjacent rows sharing variables
``sweep_drain``         three-row table in which each row shares a variable
                        with the row before it, so that the last row of
                        every sweep after the first drains the three extra
                        cycles of the cycle bound, and at least one job
                        must run two sweeps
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
``plain_and_search``    one plain-BP job, then one search job on a small
                        code on which the model runs trials, also the
                        gate-level test
======================  ======================================================

A reset is released by a nonblocking assignment at a clock edge, as a
register would release it. The edge that samples ``rst_n`` low for the last
time therefore starts its assertion attempts with ``rst_n`` already high, and
a ``disable iff (!rst_n)`` alone does not cover it. ``chv_top_sva`` adds a
registered copy of ``rst_n`` to its disable condition for this reason.

The same testbench runs on the synthesized and the routed netlist of the
small build (``make gatesim`` and ``make gatesim-routed``). The file list
``dv/tb/tb_gate.f`` leaves out the unit checkers, because they bind inside
units that a flat netlist no longer has, and keeps ``chv_top_sva``, which
reads the ports only there. Every register of the netlist starts at x. The
assertion ``controls_known`` requires the valid and ready outputs of the four
buses and ``irq`` to be known from the cycle after the first reset edge on.
A copy of the netlist with one input of the gate that drives ``irq`` tied to
x fails it.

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

A case holds ``table_l64.txt`` and ``table_l16.txt``. The generator
numbers the variables of a bivariate-bicycle window by block colours, which
gives both builds one numbering, and then one ``logicals.txt`` and one
``jobs_<label>.txt`` per rate serve both. Where the colouring fails for rows
of two cosets (bb72_r3), each build is packed on its own. An annealing places
the checks in rows so that no row repeats a variable and no two neighbouring
rows share one, and a tabu search then gives each variable a bank that none
of its rows repeats. Row counts are tried upwards from the lower bound, with
four random restarts each. Such a case has ``logicals_l<lanes>.txt`` and
``jobs_<label>_l<lanes>.txt`` for each build, with the same syndromes and
the errors in the build's own numbering. The testbench and the rate scripts
take the build's own files where they exist. ``dv/py/test_codes.py`` maps
every table column back to a window variable by the checks it touches, and
requires the logicals and the errors of every build to name the same window
variables.

Directed tests
~~~~~~~~~~~~~~

The directed tests below cover the search cases and the interface rules of
the design review. The search tests draw small tables, priors and syndromes
until the model shows the wanted case, then run that job on the block and
compare it with the model like any other job. A search test that finds no
case fails.

=========================  ===================================================  ========
Test                       Checks                                               Finding
=========================  ===================================================  ========
``search_oscillator``      at least two variables flip in each of the last      R4, R8
                           four plain-BP sweeps, the search pushes to level
                           ``SNAPSHOTS - 1`` (depth ``SNAPSHOTS``) and ends
                           invalid with trials, results and cycle bound as
                           modelled
``search_out_of_image``    check 0 repeated in a row of its own with the        R4
                           opposite syndrome bit, so no correction exists.
                           The model must end invalid, spending the whole
                           budget (24 to 48 trials) and reaching level
                           ``SNAPSHOTS - 1``
``search_r2``              two-row tables whose level-0 sweep has every check   R2
                           satisfied at its update, a late flip and a final
                           hard decision that does not satisfy the syndrome.
                           Every candidate of the model's first list must lie
                           on a check that the base leaves unsatisfied, the
                           list must hold a late-flipping variable when K
                           covers those checks, and the job runs trials
``search_r3``              a ranked candidate list (K of 6 or more) holding     R3
                           at least six offers of count 6 or more from the
                           same row
``search_reset_restore``   reset at 6-cycle steps around the cycle at which     none
                           plain BP of a job with trials ends, which covers
                           the first restore, then the same job again
``abort_waiting``          abort of a job waiting for its syndrome, of a job    R7
                           with one beat of its packet taken and of a job
                           whose last beat was taken with no job ahead. Each
                           ends aborted with no correction, its packet is
                           drained and the next job is not affected
``abort_race``             ``ABORT`` naming a job after its header has          S5
                           started, with the next job (another tag) waiting,
                           or with the next job of the same tag submitted
                           after the write
``abort_running``          aborts of search jobs in plain BP and in trials,     R7
                           header within ``2 * IC``, model stopped at the
                           reported sweep, counters
``abort_launch``           one search job with trials for each cycle of a       V4
                           range around the end of plain BP, aborted one
                           cycle later each time, so that aborts meet every
                           cycle from the pass summary to the first trial's
                           first row. Aborts must end jobs both before and
                           in the first trial
``bound_constants``        ``CHV_IC_FIXED``, ``CHV_FINAL_FIXED`` and            V5
                           ``CHV_RC_FIXED`` against the testbench's IC and RC
                           for W of 1 to 3 and N of 1 and ``N_MAX``
``synd_missing``           three queued jobs with packet 1 lost, and with       S1
                           the ``TLAST`` of packet 1 lost so that it runs
                           into packet 2
``synd_timeout``           ``SYND_TIMEOUT`` of 1 to 3: the header of the        S1
                           rejected job 256 to 256 + 64 cycles per unit after
                           its submit, the next waiting job rejected one
                           period later, no rejection when the value is 0
``synd_timeout_held``      ``SYND_TIMEOUT`` of 1. A job that runs all 60 of     S1
                           its sweeps and one of at most 3 sweeps hold both
                           syndrome buffers while the packets of two more jobs
                           wait at the boundary for thousands of cycles. Both
                           are decoded as modelled, and ``CNT_STRAY`` stays
                           zero. For a lone job and T of 1 and 2,
                           ``s_axis_tready`` is high from the cycle in which
                           ``s_axil_bvalid`` of the submit rises through the
                           256 * T-th counted cycle and low after it. The
                           header follows within 32 cycles, a loose limit
                           because no latency from a rejection to its header
                           is specified. A first beat of the job or of a
                           younger job taken in that cycle wins (decoded, or
                           the job rejected with ``SYND_MISSING``), and one
                           taken in the next cycle is a stray or pairs with
                           the younger job. A job held back behind both
                           buffers whose packet never comes is rejected after
                           exactly 512 counted cycles (T of 2), none of them
                           before the blocking job could end
``synd_timeout_change``    A lone job whose packet never comes, with            S1
                           ``SYND_TIMEOUT`` written in an aimed perform cycle
                           while it waits: 0 to 1 and 0 to 2 in counted cycle
                           300, 3 to 2 in 600 and 300, 2 to 1 in 256, 1 to 2
                           in 128, 255 and 256. The expected end is the rule
                           run cycle by cycle, and ``s_axis_tready`` must be
                           high from the cycle after the submit through that
                           cycle and low after it, with the header within 32
                           cycles. Under a limit of 1, an ``ABORT`` performed
                           in counted cycle 256 leaves the job rejected with
                           ``SYND_TIMEOUT`` and one in cycle 255 aborts it.
                           With ``m_axis`` held for 3 cycles at every header,
                           a waiting packet is taken in the cycle in which the
                           header of a decoding job, and then of an aborted
                           job with its whole syndrome, is first valid. With a
                           decoding job in the other buffer, ``s_axis_tready``
                           is high in the cycle after ``TLAST`` of a packet
                           whose ``TLAST`` comes a beat early or late, or
                           whose job was aborted between its beats
``synd_bitcount``          bit counts of 0, M - 1, M + 1, 64, 128, 134,         S2
                           65535 and M + 32768 on a packet of the right length
``packet_early``           a packet offered before its job is submitted is      S4
                           not taken before the submit and then pairs
``commit_rules``           a table write after a commit (not committed, next    R5
                           job rejected with ``0x01``), prior writes that
                           keep the commit, a commit request refused while a
                           job is queued, a table write during the check
                           pass (SLVERR, the pass result and later jobs use
                           the old table), a prior write into the buffer of a
                           queued job (SLVERR, the other buffer written), the
                           cycle of the ``commit`` interrupt against the
                           commit time for a passing table with 200 idle
                           rows, a missing check and N of zero
``commit_refused_length``  commit requests of a code with 64 more variables,    R5
                           refused while a job decodes and two wait, while the
                           last job decodes, while its result is held on
                           ``m_axis`` and during a check pass:
                           ``CODE_STATUS``, ``CNT_REFUSED``, the refused
                           interrupt bit and ``irq``. A table write beside the
                           first is refused with SLVERR. The results of the
                           jobs in flight and of a job after the refusals have
                           the correction length of the committed N, as
                           modelled and on the port, and a job after an
                           accepted commit of the second code has the new
                           length
``axi_bursts``             FIXED, WRAP, burst type 3 and every size but 8       R5
                           bytes write nothing. A burst over the reserved
                           bytes of row 0 into row 1 and a burst past the end
                           of a prior buffer get SLVERR and write their other
                           beats. Read bursts of 1 to 256 beats
``queue_full``             a fifth submit while four jobs wait is refused:      none
                           no result, ``STATUS``, ``CNT_REFUSED``, the
                           refused bit and ``irq``
``settings_errors``        every out-of-range setting rejected with ``0x02``,   none
                           the legal limits accepted, not committed reported
                           before settings
``worst_packing``          tables past ``E_MAX`` fail with ``EDGES``. The       R9
                           limit tables decode three jobs (large: 315 rows of
                           four weight-13 checks and one of weight 4, 316
                           rows. Small: 455 rows of one weight-9 check, one of
                           weight 1 and 56 idle rows, 512 rows)
``reset_ports``            reset with a register write, a table burst, a        R6
                           syndrome packet and a result packet each cut in
                           the middle. Every port is offered a transfer in
                           the first cycle after reset and takes none in that
                           cycle. The held syndrome beats drain as one stray
                           packet, and later jobs match the model
``register_map``           reset values, every unmapped offset (SLVERR, zero    none
                           data), RW fields, RO and WO behaviour,
                           ``IRQ_STATUS`` write-one-to-clear, ``irq`` and its
                           enable, completion records in order, a lost ninth
                           record, ``CNT_CLEAR``, a read and a write issued in
                           the same cycle (the read returns the value before
                           the write)
``exact_x1``               frozen cases. Plain BP: the level-0 base is a        X1
                           sweep with X = 1 that has a check unsatisfied at
                           its update and a late flip, an earlier sweep had
                           no more checks unsatisfied at update plus late
                           flips, and the job returns that sweep's hard
                           decision with best U 1. Trials: a trial whose only
                           sweep below U_d is its last one, which has a late
                           flip and at least U_d checks unsatisfied at update
                           plus late flips, and which pushes
``exact_x2``               frozen cases on one-row and two-row tables: the      X2
                           level-0 base is plain BP's next-to-last sweep and
                           is restored by the first trial, or a trial pushes
                           its next-to-last sweep and a later trial restores
                           it
``exact_x3``               on a table of 120 to 160 rows, job B aborted 4 to    X3
                           W cycles after the last result beat of job A,
                           whose correction is not zero. At least one abort
                           must land in B's first sweep, and each such header
                           must show status aborted, no correction and best
                           U 0. Then aborts at W/6 steps across the last
                           plain-BP sweeps and the pass of a job whose pass
                           finds a new minimum, of which at least one must
                           end with the pass's decision
``exact_x4``               frozen depth-2 cases in which a level-1 trial ends   X4
                           with X below U_0, the level is popped and a
                           level-0 trial follows
``exact_x5``               random search jobs on random tables and on a         X5
                           one-row table, each compared with the recursive
                           form, then 3 to 6 jobs found by the model that
                           spend the whole budget, reach level depth - 1 and
                           pop at least twice
=========================  ===================================================  ========

Every job of the ``exact_*`` tests is also decoded by ``chv_search_ref``, and
the two model forms must agree. The frozen cases of ``exact_x1``,
``exact_x2`` and ``exact_x4`` are in ``dv/tests/exact/<x1|x2|x4>.txt``. Each
case gives the table, the priors, the syndrome and the job settings, and is
legal in both builds (N at most 16, at most four checks of weight four per
row, depth at most 2). The test reads the file, checks that the model still
shows the case's shape, fails when it does not or when a category has no
case, and runs the job on the block against the model. The cases were found
by the same test run with ``+FIND=<n>``, which draws random small tables,
priors, syndromes and jobs, keeps the first n cases of each category that
the model shows, writes them to ``build/exact/<x1|x2|x4>.txt`` and runs
them. Cases that the design before the exact count passed were left out of
``x1.txt``.

The restore property (a restore followed by a trial with no flip reproduces
the uninterrupted run) is checked on the model in the model self-test.
Posteriors, check states, the counts of checks unsatisfied at update and of
late flips and the hard decisions must match for three sweeps, and X from
the second sweep on, because the first sweep after a restore evaluates the
hard decision of the sweep before it. The ports cannot show it, because
every trial forces a flip, so the design is checked by the restore check of
the scoreboard in every test that runs trials.

Random start state
------------------

Every test runs in four states from unknown values. A test list line that
carries the marker ``start=random`` runs its test with ``chv_top`` and every
instance below it in two states, from a random state drawn from the test's
seed. A register without a reset then holds a random value instead of
``x``. The testbench, its interfaces and its classes stay in four states.
The checkers bound into the design fall inside the two-state part, so their
assertions are dropped in these runs (``tools/README.rst`` gives the
reason). The scoreboard and the checks of the test itself stay.

``reset_traffic``, ``reset_ports``, ``register_map``, ``back_to_back``,
``search_random`` and ``search_reset_restore`` run this way with seed 1 in
both builds, beside their four-state runs. A known issue listed for a test
and build applies to both runs.

The random start was checked on copies of ``rtl/`` of commit ``cce8b19``,
each with one reset assignment of ``chv_regs_q`` removed, in the small
build.

=====================================  =====================================  =====================================
Register without reset                 Four-state runs                        Random-start runs
=====================================  =====================================  =====================================
``commit_refused_reg``                 ``register_map`` passes                ``register_map`` fails on the reset
                                                                              value of ``CODE_STATUS``
``irq_status_reg``                     ``register_map`` passes                ``register_map`` fails on the reset
                                                                              value of ``IRQ_STATUS``
``aw_have_reg``, ``w_have_reg``,       ``smoke`` and ``reset_traffic`` fail   ``smoke`` and ``reset_traffic`` fail
``bvalid_reg``, ``rvalid_reg``
``live_reg``, ``ar_have_reg``          ``smoke``, ``reset_traffic``,          all four pass
                                       ``register_map`` and
                                       ``back_to_back`` fail
=====================================  =====================================  =====================================

The register master returns read data as two-state ``bit`` values, so an
``x`` bit reads as 0 and a four-state run cannot see a missing reset of a
register whose reset value is 0. A random start of one seed can also draw a
harmless value, as the last row shows. The two kinds of run complement each
other.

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
* An empty ``COMPL`` read is checked for bit 31 only. The specification
  gives no value for the other bits.
* Only the named fields of a RW register are compared after a write.
* A job whose decoding ends before an ``ABORT`` write takes effect (success,
  or the end of its last sweep or parity-only pass) is compared with the
  whole model run.
* An aborted header gives the sweeps completed, which places the abort at
  that sweep's boundary. When that sweep is the last of a phase, the header
  cannot tell an abort that arrived before the boundary (no pass) from one
  that arrived during the pass or before the next trial (the pass's decision
  taken). The scoreboard then accepts either model run, and
  ``exact_x3`` requires that the second is seen.
* The candidate of a trial counts as forced on the current path through the
  pass that follows the trial's last sweep, so it does not offer in that
  pass.
* The specification names an abort "during the first two sweeps of plain
  BP" as one that leaves no decided sweep. The model follows the rule that
  the job ends at the first boundary after the write, after that boundary's
  decisions, so only an abort that ends the job at the boundary after sweep
  1 leaves no correction. The boundary after sweep 2 decides sweep 1.
* The checks per row (``CPW``) are 16 in the large build and 4 in the small
  build. The shared header does not carry them, so the testbench sets them
  itself.

Formal proofs
-------------

The job queue of ``chv_regs_q``, the search controller ``chv_bt_search``
and the slot map of the decision unit ``chv_bt_decide`` are proved with
SymbiYosys in the small build. Each proof has a harness module in
``formal/`` that instantiates the unit, leaves every input free within the
assumptions listed below and holds the properties.
Yosys accepts no SVA sequences or implications, so every assumption and
property is a clocked ``assert property`` (or ``assume property``) of one
expression, written as ``!A || B`` where an implication is meant. The
harnesses read internal registers of the unit by hierarchical name. The
reader refuses a variable index into a memory of another module, so each
queue slot is copied into the harness with a constant index. In every
harness ``rst_n`` is low in the first cycle and free afterwards.

``make formal`` runs four tasks for each proof and fails unless every task
passes. A failed assertion, a failed induction step, an unreached cover
statement, a time-out (240 s per task) and a missing tool are all failures.

=========  ==================  ==============  ===============================
Task       Engine              Depth           Purpose
=========  ==================  ==============  ===============================
``prove``  smtbmc with Yices   8               unbounded proof by k-induction
``pdr``    ABC ``pdr``         unbounded       second unbounded proof, which
                                               finds its own invariants
``bmc``    ABC ``bmc3``        24 (queue,      counterexample trace for a
                               decision),      fault deeper than the
                               32 (search)     induction depth
``cover``  smtbmc with Yices   24 (queue,      every cover statement reached
                               decision),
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

Decision unit
~~~~~~~~~~~~~

The harness uses ``SNAPSHOTS`` 2 and leaves the summary, its flags and
counts, the launch, both level numbers, the write-back advance and
``list_valid`` free, assuming only that a launch never meets a summary. It
proves that the slot map stays a permutation, that a capture write never
targets a level slot and that its slot does not become a level on the next
edge, that a capture in a summary cycle never targets the spare that this
summary decides, that at most one slot holds an undecided sweep and that
this slot is the spare in use, that the restore slot is the slot of the
restore level, and that the two best-array copies never fire together. The
``prove`` task closes the proof by 8-step induction and ``pdr`` without a
depth, and the covers reach a swap with a capture write and a swap while
neither level is in its reset slot. The list-save queue is outside the
proof and is checked by ``chv_bt_sva`` in simulation.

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
decision unit      prove      pass         < 1
decision unit      pdr        pass         < 1
decision unit      bmc        pass         < 1
decision unit      cover      all reached  < 1
=================  =========  ===========  ========

All twelve tasks take about 70 s.

Each property set was checked against hand-made faults in a copy of the
unit. The ``bmc`` task found every one: a head that does not advance, a push
into a full queue, a count that misses a simultaneous push and pop, a slot
overwritten by a register write, a corrupted seed, an abort marking the
wrong slot, an off-by-one budget test, a trial start that ignores the
budget, a pop that does not lower the level, a push without room, a missing
end on a spent budget and a trial that is not counted.

Backtracking targets
--------------------

``cases_search`` runs every job of a case file twice through the block, first
with the search off and then with the search on, and the scoreboard checks
every result of both passes against the model. The counters are checked after
each pass as in ``cases_plain``. The results are written in the
``cases_plain`` format to ``build/results/<case>_<label>_<build>_plain.txt``
and ``build/results/<case>_<label>_<build>_search.txt``. The plain-BP outcome
is taken from the search-off pass, because with the search on a plain-BP
failure is followed by trials that change the correction.

=====================  ====================================================
Setting                Value
=====================  ====================================================
depth                  ``SNAPSHOTS``
K                      8 (``+SEARCH_K=<n>``)
trial iterations       10 (``+SEARCH_TRIAL_ITER=<n>``)
trial budget           32 (``+SEARCH_BUDGET=<n>``)
window                 8
seed                   job index plus 1
maximum iterations     from the jobs file
normalization          from the jobs file
=====================  ====================================================

``dv/py/search_rate.py`` reads the table, the jobs file, the logicals of
the table's build beside it and both results files. A job fails plain BP when the correction
of its search-off result does not satisfy H e = s. A job counts as a logical
failure when its correction does not satisfy the syndrome or when the
residual error has odd overlap with one of the logicals, as in
``fp_rate.py``. The script also prints the resolved jobs that end with a
logical error, the logical failures whose correction satisfies the syndrome
and the number of plain-BP successes whose result the search changed. It
exits with 1 when a status disagrees with H e = s or when a plain-BP success
is changed, and with 2 when a file cannot be read. A missed target is
printed as a ``MISS`` line and joins the ``TARGET MISSES`` list of the test.

=========================  ================================================
Target                     Measurement
=========================  ================================================
search resolution          jobs that fail plain BP and succeed with the
                           search, over the jobs that fail plain BP, at
                           least 0.5
logical failure            rate with the search not above the rate without
                           it
=========================  ================================================

Every job of the 500 in each file is run in both builds. The logical rates
are per job. The last column counts the resolved jobs whose correction
satisfies the syndrome but leaves a logical error. The figures below were
measured with the exact-count RTL.

========  =====  =====  ========  ========  ========  =======  =====  =======
Case      Label  Build  Failures  Resolved  Fraction  Without  With   Logical
========  =====  =====  ========  ========  ========  =======  =====  =======
bb72_r2   p010   large  23        22        0.957     0.048    0.026  11
bb72_r2   p010   small  23        22        0.957     0.048    0.034  15
bb72_r2   p020   large  74        73        0.986     0.166    0.102  41
bb72_r2   p020   small  74        74        1.000     0.166    0.092  37
bb144_r2  p008   large  32        32        1.000     0.064    0.034  17
bb144_r2  p008   small  32        32        1.000     0.064    0.034  17
bb144_r2  p015   large  74        72        0.973     0.148    0.080  38
bb144_r2  p015   small  74        70        0.946     0.148    0.078  35
========  =====  =====  ========  ========  ========  =======  =====  =======

Both targets are met in every file, and the search changed no plain-BP
success. Note that about half of the resolved jobs (50 % to 68 %) end with a
logical error, so the logical failure rate falls by less than the
resolution fraction suggests.

Code coverage
-------------

Line and branch coverage are measured in Verilator, because the team
simulator counts neither. ``make coverage`` builds the same class-based
testbench and the unit testbenches with line and user coverage, runs the
coverage list in parallel on every core, merges the data of all runs and
reports each file of ``rtl/``. Testbench, model and assertion code is left
out of the figures. ``.ci/run`` runs the target.

The decoder and the post-processor are reported apart. The decoder's
figures count its own files over the ``top`` runs and the unit runs of its
units, and the post-processor's count ``rtl/chv_osd_*.v`` over the ``osd``
runs and the runs of ``tb_osd_elim``, as the section Code coverage of the
Ordered-statistics post-processor verification plan describes. The RAM
wrapper ``chv_ram_1p`` is counted with the decoder.

A line is a source line of a procedural statement as Verilator counts it, so
continuous assignments and port connections have no line count. A branch is
one arm of an ``if`` or of a ``?:`` operator. A point that is reached in any
instance of a module, in either build, is covered.

The target is 90 % of the lines and 90 % of the branches, each summed over
the block's RTL files after the exclusions. ``make coverage`` fails when:

* either total of either block is below the target,
* a run of the list fails or times out (900 s per run), or a run leaves no
  coverage data,
* a file of a build's file list has no coverage data and is not listed as
  a file without code, or a build has no data at all,
* a bin of the test plan's covergroups or a ``cover`` statement of the
  assertion files is never hit and not excluded,
* an exclusion has no reason, matches no source line or no coverage point,
  or excludes a point that was hit.

The target prints the figures per file, the uncovered lines and branch
arms, every cover bin with its hits and a closing summary of lines,
branches, the figures of each build, cover points hit, missed and excluded,
and the exclusions used.

=============================  ===============================================
Output in ``build/coverage/``  Contents
=============================  ===============================================
``report.txt``                 the printed report
``annotated/``                 sources with hit counts, uncovered lines
                               marked with ``%``
``merged.dat``                 coverage data of all runs
``tests/``                     one log per simulation
=============================  ===============================================

Coverage list
~~~~~~~~~~~~~

``dv/tests/coverage_list.txt`` names the runs. ``include small`` takes every
``top`` and ``unit`` run of the small build from ``dv/tests/testlist.txt``,
and ``include osd small`` every ``osd`` run of it, so a test added there is
measured without an edit. A run line in the test
list format replaces the test list's runs of the same kind, build and test,
and for a build that is not included it adds the run. A line
``skip <kind> <build> <test> <reason>`` leaves the test out, and the report
prints the reason. A test named in ``dv/tests/known_issues.txt`` for a
build is left out of that build in the same way, because a failing run
leaves incomplete data, and every other failing run fails the target. A run
or skip line whose test is not in the test list fails the target. The
marker ``start=random`` is dropped, because every Verilator run starts from
a random two-state state.

Verilator runs the search tests that draw tables until the model shows a
case many times slower than the team simulator, because they randomize a
job for every draw (``tools/README.rst``). The list therefore runs one seed of
``search_oscillator`` and of ``search_out_of_image`` (about 140 s and 220 s
built for coverage) and leaves ``search_r3`` out.

Every RTL source line of the large build is also elaborated by the small
build, as a comparison of the coverage points in the code that Verilator
generates for each build showed. The large build differs in the number of
instances (64 lanes, four snapshots, more merge levels of the candidate
sort), which the small build cannot reach. The list therefore adds 16 short
runs of the large build. Their coverage compile is the longest step of the
target, and every small-build run ends before it. With four compile threads
and four simulations at a time, on this machine of 8 cores under other
load, it took 9 and 13 minutes in runs at commits ``b4c452d`` and
``37f0b2a``, against 2 minutes for the small build, and the whole target
took 9.6 and 14.0 minutes. A run on 8 idle cores was not timed. Because the
compile is the critical path, it is expected to take no longer there.

Not measured
~~~~~~~~~~~~

The branch of the RAM wrappers ``chv_ram_1p`` and ``chv_ram_2p`` that maps
an array to the SRAM macros (tiles, bank select register and bank
multiplexers) is elaborated only under ``CHV_SRAM_MACROS``, which synthesis
alone defines, so no simulation measures it.

``search_r3`` is left out of the list. It draws about 180,000 tables and
randomizes a job for each, and a run of seed 3 built for coverage was
stopped after 15 minutes without a case. No seed shortens it much, because
a case turns up in about one draw in 45,000.

The figures count a line or branch arm as covered when any instance reaches
it, so an instance that no run reaches is hidden by another instance of the
same module. The report lists, for information, the points of each build
that some instance leaves unreached. They do not fail the target.

Cover points
~~~~~~~~~~~~

The cover points of the test plan are counted from the covergroup bins that
Verilator writes into the same coverage data, and the assertion ``cover``
statements are counted the same way. ``get_coverage()`` returns 0 in
Verilator, so it is not used. The bin counts agree with the ``cover`` lines
that each test prints.

Exclusions
~~~~~~~~~~

``dv/coverage_exclusions.txt`` holds one exclusion per line, followed by its
reason. An RTL exclusion names a file and a regular expression between
slashes, and takes every coverage point on the lines that the expression
matches. It can be narrowed to one branch arm
(``rtl/chv_synd_intake.v /wait_count_more = .../@cond_then``). A bin
exclusion names the bin (``cover cg_job.status_x_err.rejected_x_none``). A
file without procedural code is named with ``nocode``. Because exclusions
name the text and not the line number, they follow the RTL when it moves.

=========================  ===================================================
Excluded                   Reason
=========================  ===================================================
state ``default`` arms     every state is named in the case, in
                           ``chv_bt``, ``chv_bt_search`` and
                           ``chv_code_check``
wait counter saturation    needs 2^32 cycles of one waiting job
status and error pairs     only a rejected job has a nonzero error code, and
                           every rejection has one (19 bins)
stalled rejected result    a rejected job has no correction to stall
files without code         ``chv_top``, ``chv_synd`` and ``chv_vnu_xbar``
                           hold instances and continuous assignments only
=========================  ===================================================

Results
~~~~~~~

The figures below come from one run of ``make coverage`` at commit
``b4c452d``, with four simulations at a time (``COVERAGE_ARGS="--jobs 4"``,
``NPROC=4``). It took 9.6 minutes, and the target passed. All 89 runs of the
list passed and left data.

=====================  ==============  ===============
File                   Lines           Branches
=====================  ==============  ===============
``chv_bt.v``           42/42           41/42
``chv_bt_decide.v``    31/31           30/30
``chv_bt_pipe.v``      37/37           34/34
``chv_bt_search.v``    17/17           18/18
``chv_bt_snap.v``      11/11           8/8
``chv_cnu.v``          70/70           44/44
``chv_code.v``         69/69           54/54
``chv_code_check.v``   165/165         57/58
``chv_osc.v``          29/29           32/32
``chv_osc_merge.v``    32/32           12/12
``chv_ram_1p.v``       1/1             4/4
``chv_ram_2p.v``       2/2             6/6
``chv_regs_q.v``       91/91           98/98
``chv_synd_format.v``  27/27           8/8
``chv_synd_gather.v``  0/0             2/2
``chv_synd_intake.v``  42/42           53/53
``chv_synd_parity.v``  27/27           16/16
``chv_vnu.v``          9/9             31/32
``chv_vnu_bank.v``     15/15           22/22
total                  717/717 (100)   570/573 (99.5)
large build alone      712/716 (99.4)  567/573 (99.0)
small build alone      717/717 (100)   570/573 (99.5)
=====================  ==============  ===============

Every cover point of the test plan and every assertion ``cover`` statement
was hit (86), apart from the 20 excluded bins. ``drain_of_three_cover``,
the full extra drain of the cycle bound, is reached by ``sweep_drain``
alone.

The three branch arms that no run takes are listed below. None is
excluded.

==============================================  ==============================
Branch arm                                      Note
==============================================  ==============================
``chv_bt.v``, ``ST_RESULT`` with ``res_ready``  not known to be reachable,
low                                             because ``chv_bt`` leaves
                                                ``ST_SEND`` only after
                                                ``result_done``
``chv_code_check.v``, ``lowest_desc`` with no   unreachable, because the
bit set                                         function is called only when
                                                its argument is not zero
``chv_vnu.v``, forcing from a prior written     a forced variable whose prior
as -32                                          was written as -32
==============================================  ==============================

The first two arms were removed after this run. ``ST_RESULT`` waits for no
ready (``1aaa500``), because the formatter is free in every cycle in which
``chv_bt`` offers a result, which ``chv_synd_sva`` asserts. The no-bit case of
``lowest_desc`` was dropped with the descriptor walk (``719d8f6``).

Mutation testing
----------------

The mutation test measures whether the tests see a fault in the RTL of the
units. The faults are listed in ``dv/mutants/table.tsv``, one changed line
each. They are deliberate test bugs, and every one is applied only to a copy
of ``rtl/`` in the build folder. The product holds no switch for them.

The table holds 62 rows. Rows m01 to m30 were drawn on the decoder units, 15
on control lines and 15 on datapath lines. Rows m31 to m46 were drawn later
on the post-processor units and rows m47 to m62 on the sliding-window
manager's units, 8 on control lines and 8 on datapath lines in each draw.
The three draws are scored as one table, so the two waivers are shared by
all 62 rows. Every draw is committed before any run. A row leaves the table
only when its copy does not build. When the RTL moves a row's line, the row
is given the line's new number. When the line itself is gone, the row is
replaced by the same operator on the code that took over the line's job, and
its note says so. Later draws only add rows.

=========  ==============================================================
Column     Contents
=========  ==============================================================
id         ``m01`` onwards, in file and line order of the draw
file       RTL file, relative to the repository
line       line number in the commit of the next column
commit     commit in which the line number counts
unit       ``bt``, ``cnu``, ``code``, ``osc``, ``regs_q``, ``synd`` or
           ``vnu``, and ``osd_regs``, ``osd_table`` (with
           ``chv_osd_table_pass``), ``osd_intake``, ``osd_select``,
           ``osd_elim``, ``osd_cs`` or ``osd_out`` on the post-processor,
           and ``win_regs``, ``win_intake``, ``win_seq``, ``win_submit``,
           ``win_build``, ``win_scatter`` or ``win_commit`` on the manager
class      ``control`` or ``datapath``
operator   name of the change, from the operator table below
old        the line as drawn, without its indentation
new        the line with the fault
test       the test that must catch the fault, as a test list entry
           (kind, build, name, seed)
status     ``open``, ``killed``, ``survived``, ``equivalent`` or ``waived``,
           the last two followed by the reason
note       where the row was drawn, when its line has moved since, and
           why a row was replaced or given another test
=========  ==============================================================

Drawing
~~~~~~~

``dv/mutants/draw.py`` reads the RTL of the units from a commit (``HEAD``
by default), so that uncommitted edits are never drawn. The decoder draw
reads the files of the decoder units, which are every ``rtl/chv_*.v`` except
``chv_top.v``, the RAM wrappers and the post-processor. The post-processor
draw (``--draw osd``) reads every ``rtl/chv_osd_*.v`` except
``chv_osd_top.v`` and appends its rows to the table, and the manager draw
(``--draw win``) does the same with every ``rtl/chv_win_*.v`` except
``chv_win_top.v``. A
candidate line is an assignment or an ``if`` condition to which at least
one operator applies. The reset test itself (``if (!rst_n)``), loop headers
and generate conditions are left out, but the assignments of a reset branch
are candidates.

A line is control when it assigns a signal, or tests a condition, whose name
contains a handshake, enable, counter, pointer, stall, hold, start, end or
abort word (the list is in the script). A line that reads a state register
or counts a register up or down is also control. Every other candidate is
datapath. The lines of each class are drawn with ``shuf``, whose random
source is an AES-CTR stream keyed by the draw's own seed string in the
script, so every draw can be repeated.

==============  =========================================================
Operator        Change
==============  =========================================================
``eq``, ``ne``  ``==`` and ``!=`` swapped
``le``, ``ge``  ``<=`` to ``<``, ``>=`` to ``>``
``lt``, ``gt``  ``<`` to ``<=``, ``>`` to ``>=``
``land``        ``&&`` to ``||``
``lor``         ``||`` to ``&&``
``and``         binary ``&`` to ``|``
``or``          binary ``|`` to ``&``
``xor``         ``^`` to ``~^``
``add``         binary ``+`` to ``-``, outside bit selects
``sub``         binary ``-`` to ``+``, outside bit selects
``not``         one ``~`` or ``!`` removed
``const``       a constant moved by one, a one-bit constant inverted
``index``       a constant bit index moved by one
``cond``        an ``if`` condition inverted
==============  =========================================================

An operator acts on the first place where it applies, in the right-hand
side of an assignment or in the condition of an ``if``. Replication counts
are never changed. Of the operators that apply to a line, in the order of
the table, the one at the position given by the line number modulo their
count is used.

Running
~~~~~~~

``make mutants`` runs every row, and ``MUTANTS="m04 m26"`` selects rows.
For each row ``dv/mutants/run.sh`` copies ``rtl/``, follows the line
from its commit to the working tree with ``git diff``, checks that it still
reads as the old text, writes the new text into the copy and runs the row's
test on the copy through ``dv/run_tests.py --rtl-dir``. A line inside a
changed hunk is gone. The bench list of ``tb_osd_elim`` names
``rtl/chv_osd_elim.v`` itself, so its runs start a copy of the runner in a
tree whose ``rtl/`` is the faulty copy and whose ``dv/`` links to the
repository. Every test
named in the table also runs once on an unchanged copy, because a test that
fails without the fault can kill nothing. The rows run in parallel on
``MUTANT_JOBS`` slots (all cores by default).

===========  ===========================================================
Result       Meaning
===========  ===========================================================
killed       the test failed on a check: an ``ERROR`` line of the
             testbench, a failed assertion or the cycle watchdog
survived     the test passed
build-error  the copy does not compile, and the row leaves the table
gone         the line no longer reads as the old text, which fails the
             run until the row is moved or replaced
timeout      the wall-clock limit (``MUTANT_TIMEOUT``, 900 s) stopped the
             run
error        the run failed with no check firing
unjudged     the test fails on the unchanged copy as well
===========  ===========================================================

Only ``killed`` is a kill. A row whose status is ``waived`` is listed with
its reason and not run. A row whose status is ``equivalent`` is proved again
with ``dv/mutants/prove.sh`` in one of the same slots, and it counts as
failing when the proof does not pass, so a change of the RTL cannot leave a
stale proof behind. A row that is listed in
``dv/tests/known_issues.txt`` as ``<id> mutant <reason>`` is run, and when
it is not killed it is reported as ``KNOWN`` and does not fail the target.
The target prints one line per row, a ``N killed, N survived`` line and a
line with the equivalent, waived, known and failing counts, and writes
``build/mutants/results.tsv``. It fails when any other row is not killed or
when more than two rows are waived.

Proofs of equivalence
~~~~~~~~~~~~~~~~~~~~~

A survivor that no test can catch is shown equivalent with a miter.
``dv/mutants/prove.sh <id>`` builds the copy of the row, renames the modules
of the faulty file, and writes a harness that holds the unchanged and the
faulty unit with shared inputs. The first cycle is a reset, and later cycles
may reset again. Every output is asserted equal from the end of the first
reset. Registers without a reset start at zero in both units, so the proof
covers that one power-up state. The harness is proved with ``abc pdr`` after
``scorr`` in SymbiYosys, with the small build. A step of
``dv/mutants/proofs/steps.tsv`` may name ``prove`` instead, k-induction with
the SMT solver of ``--solver`` (Yices by default). Only a passing ``pdr`` or
``prove`` task counts as a proof. A task given as the second argument of
``prove.sh`` replaces the task of every step, for a run by hand. The RTL is
read by ``read_slang`` with its unroll limit raised to one million, because
the rank compare of ``chv_osc_merge`` unrolls past the default of 4,000.

A fault in a reset value changes an output of its unit, so such a row is
proved in steps, listed in ``dv/mutants/proofs/steps.tsv``. One step
compares the output only while it is valid (``--when``). The other takes
the unit that reads the output, in two faultless copies whose inputs
differ only while it is not valid (``--consumer``). The faultless copy's
input feeds the other copy where the condition holds and a free input
feeds it elsewhere. This is a multiplexer and not an assumption, because
the prover folds assumptions into the logic before it matches registers,
and the matching then fails. A row that needs assumptions on its
environment has its own harness in ``dv/mutants/proofs/<id>.sv``.

A unit with large memories is compared with them cut (``--cut-memories``).
The RAM wrappers are removed, the read data of each becomes one free input
shared by both units, and the wrapper's enable, write enable, address,
write data and mask are asserted equal in every cycle from the first.
Memories whose inputs have always agreed hold the same contents and give
the same read data, so the cut covers the real memories, from any power-up
contents that both units share. In this mode the RTL is read by Yosys' own
Verilog reader, because ``read_slang`` gives the static input variable of a
function called from two processes (``lowest_slot`` in
``chv_code_check``) two drivers and ties it to a constant. Out-of-range
part selects read a free value, a separate one in each unit. A unit that is
still too large is compared with smaller array parameters (``--param``),
which keep every line of its logic.

A row of a ``chv_osd_*`` or ``chv_win_*`` file is compared in the build
``osd_small`` or ``win_small``, which ``miter.py`` takes for such a file. Its
steps name ``--cut-memories`` also where the unit holds no RAM wrapper. In
the post-processor this is because ``read_slang`` gives the function
``sat_add`` of ``chv_osd_select`` two drivers in the same way, and in the
manager because the model that ``read_slang`` gives of ``chv_win_build`` and
``chv_win_seq`` keeps undefined bits, which the prover refuses.

A row whose miter does not finish in time is instead checked on the faulty
copy alone (``--observe``). The step names a checker in
``dv/mutants/proofs/`` that is placed beside the faulty unit. The unit's
inputs are free, the first cycle is a reset, registers without a reset start
at any value and the read data of cut memories is free in every cycle. The
checker asserts that the value set by the faulty line is never read. Which
signals read the faulty register is stated in the row's status and was
established by reading the RTL, so the proof covers the row only together
with that statement. ``--expose`` turns internal wires of the unit into
outputs for the checker. ``--free-unit`` removes a unit and leaves its
outputs free, which only adds behaviour. The checker may then assume of
those outputs only what another step of the same row asserts of that unit
alone, with the same monitor. A step on a unit that encloses the faulty one
names every module in between with ``--through``, so that each gets a faulty
twin. ``--keep-memories`` keeps the RAM models of the checked unit with any
power-up contents, where the checker needs what the memories hold.
``--fold-selects`` runs ``peepopt`` before out-of-range selects are mapped,
because a part select indexed by a product (``offset_reg`` and ``job_hist``
in ``chv_osd_select``) otherwise becomes a shift by a 32-bit amount, which
maps to about 800,000 multiplexers.

Every proof below but m49 and m30 ends in ``abc scorr``, whose one-step
induction matches every register of the faultless unit with its twin, after
which ``pdr`` closes at frame 1. In m49 one-step induction cannot show that
the flag's difference never reaches the packer's fill and beat registers, so
``scorr`` leaves them unmatched and ``pdr`` finds the invariant itself. The
times are those of ``make mutants`` on commit ``04ede18`` (``MUTANT_JOBS=6``
on eight cores), with the reading of the unit by ``miter.py`` included.

=====  ======================================================================
Row    Proof
=====  ======================================================================
m23    ``chv_synd_intake`` miter of every output, passed in 7 s
m15    ``chv_osc`` miter of every output, passed in 216 s
m25    ``chv_synd_parity`` with ``sum_exact`` compared under ``sum_valid``,
       passed in 3 s, and ``chv_bt`` consumer of ``sum_exact`` under
       ``sum_valid`` with the snapshot memory cut, passed in 16 s
m01    ``chv_bt`` with ``res_sweeps`` compared under ``res_valid`` and the
       snapshot memory cut, passed in 14 s, and ``chv_synd_format``
       consumer of ``res_sweeps`` under ``res_valid``, passed in 1 s
m09    ``chv_code`` miter of every output with its four memories cut, at
       ``N_MAX`` 64, ``M_MAX`` 32, ``E_MAX`` 256 and ``W_MAX`` 16, passed in
       31 s. At the small build's sizes it did not finish in 1,200 s in an
       earlier run, still building its model
m07    ``chv_code`` miter with the cut and sizes of m09, passed in 31 s.
       Before the memories were cut, the miter at the small build's sizes
       was stopped at 6 GB while its model was built. With the cut at those
       sizes it reached the 1,200 s limit in a run by hand on ``04ede18``,
       after 13 minutes of building its model
m49    ``chv_win_build`` miter of every output, passed in 192 s
m60    ``chv_win_seq`` with ``build_tag`` compared under ``build_start``,
       passed in 7 s, and ``chv_win_build`` consumer of ``build_tag`` under
       ``build_start``, passed in 12 s. In ``chv_win_top`` the tag reaches
       no other unit
m30    ``chv_vnu_bank`` miter of every output in ``proofs/m30.sv``, under
       two facts from the end of the first reset: a row is never loaded in
       the cycle of a visit, and after its load a row is visited with its
       first flag before any other visit, passed in 3 s on ``40bc0f1``.
       Four checkers on the faulty copy prove the facts, as the next
       paragraph describes
=====  ======================================================================

The facts of m30 are proved of the decoder in four more steps. The ``top``
step checks ``chv_top`` with ``chv_code``, ``chv_regs_q``, ``chv_cnu``,
``chv_synd``, ``chv_osc`` and the decide, snapshot and search units of
``chv_bt`` removed. It follows one free variable, held from power-up, to the
ports of its bank and asserts both facts there, with the order of rows
through the pipeline and, at the os stage, that every active lane names a
bank whose os enable is set. It assumes only what three steps prove of the
removed units alone. The ``code`` step shows on ``chv_code``, with its
memories kept, that a run of rows read in order from row 0 gives a
variable's first row its first flag, that a row holds each bank once, that
the committed size holds while jobs run and stays in range, and that a
failed code reports a fault code. The ``regs`` step shows on ``chv_regs_q``
that no commit is requested while jobs run and that an error-free job at the
head of the queue has had a committed code ever since. The ``search`` step
shows that a trial of ``chv_bt_search`` starts only in the launch state. The
``code`` step assumes in turn that rows are read only while the code is
frozen, which the ``top`` step asserts. It assumes this of earlier cycles
only, so the two steps hold together by induction on time. ``code`` and
``top`` pass k-induction at depth 1 with Bitwuzla, in 119 s and 56 s in
``make mutants`` on commit ``40bc0f1``, and ``regs`` and ``search`` pass
``pdr`` in under a second each. ``code``, ``regs`` and ``top`` run at
``N_MAX`` 128, ``M_MAX`` 128, ``E_MAX`` 256 and ``W_MAX`` 4, which leaves a
table of four rows, and the bank miter at the small build's 64 rows a bank.
That the touch bit leaves a bank only through the update of a visit, which
ignores it under the first flag, was established by reading ``chv_vnu``. The
code and top checkers take their widths from the ports they read and stop at
elaboration where the table layout or the row count differs from what they
name. The monitors that one step asserts and another assumes are included
from ``m30_code_monitor.svh`` and ``m30_regs_monitor.svh``, so both steps
read the same text.

Each kind of proof was checked against a fault that must show, on commit
``cb851d5``. Comparing ``res_sweeps`` of m01 at all times fails (82 s), the
``chv_code`` miter of the killed row m08, with the cut and sizes of m09,
fails (120 s), and the ``chv_osc`` miter of the killed row m17 fails at
frame 7 (1,090 s). Two controls of an earlier run were not repeated:
inverting the snapshot write data in the faulty copy, which failed on the
cut write data, and a consumer copy of ``chv_bt`` whose ``sum_exact`` may
differ at all times, which failed. The proofs of m07, m49 and m60 were
checked in the same way with the scripts of commit ``04ede18``. The
``chv_code`` miter of m08 with the cut and sizes of m09 failed again (39 s),
the ``chv_win_build`` miter of the killed row m48 failed at step 3 (15 s),
comparing ``build_tag`` of m60 at all times failed at step 1, and a consumer
copy of ``chv_win_build`` whose ``build_tag`` may differ at all times failed
at step 2. The m30 steps were checked in the same way while they were
written, each with its assertion replaced by one that must fail: the bank
miter without the first-flag fact (step 1), a trial that never starts (step
4), no error-free job at the head of the queue (step 4), no run that reads
the variable in a lane without its first flag (step 21, by bounded model
checking), every visit of the variable's row with its first flag (step 19),
the first-flag assertion of ``top`` without the first-flag fact of ``code``
(step 9) and no valid os stage (step 9). Each failed.

The checks of a faulty copy alone also end in ``abc pdr``. Their times are
those of ``make mutants`` on commit ``f87f94f`` (``MUTANT_JOBS=2``), with the
reading of the unit by ``miter.py`` included.

=====  ======================================================================
Row    Check
=====  ======================================================================
m41    ``chv_osd_select``, ``in_prefix`` is low in the cycle after a reset,
       take or abort, passed in about 30 s
m42    ``chv_osd_select``, the state is not ``SEL_PASS`` in the two cycles
       after a reset, take or abort, passed in about 30 s
m36    ``chv_osd_elim`` and ``chv_osd_cs``, each done pulse answers a start
       that no earlier pulse or abort has answered, passed in 81 s and 3 s.
       ``chv_osd_top`` with both of them, ``chv_osd_table`` and
       ``chv_osd_regs`` removed, a header is loaded only for a head buffer
       written by a first beat since the reset, under the done pulses of the
       two steps before and with 21 helper assertions, passed in 94 s
=====  ======================================================================

Each check was also run with its assertion replaced by one that must fail:
``in_prefix`` never high, the state never ``SEL_PASS``, ``elim_done`` and
``cs_done`` never high, and no header loaded in ``OUT_HEAD0``. Each of them
failed, so the states that the checks rule out after a reset, take or abort
are reached elsewhere, and the assumptions of the ``chv_osd_top`` step leave
its results reachable.

Results
~~~~~~~

``make mutants`` on commit ``40bc0f1`` (``MUTANT_JOBS=6``) ran all 62 rows
in 227 s. It killed 50 and proved 12 equivalent, with no row open, known or
waived. Every test named in the table passed on the unchanged copy. Of the
decoder rows m01 to m30, 23 are killed and seven (m01, m07, m09, m15, m23,
m25 and m30) are proved equivalent. The post-processor rows m31 to m46 and
the manager rows m47 to m62 have their results in the post-processor and
manager verification plans.

No row has been drawn again and no row has left the table, so none was
restored. The changes to rows since their draws are the following. Two rows
were rewritten because their lines were gone (m04 and m05, below). Rows
whose lines moved were given the new line numbers, m40 in
``chv_osd_walk.v`` when the column walk left ``chv_osd_select.v``. Eight
rows name another test than their draw gave them. After the first run
(``df5e8f6``) m06, m10, m12, m20 and m22 were named against the tests that
catch them, and m28 against ``search_random``, which it later left again
(below). m49, m50 and m60 were named against other tests in ``497032a``,
where ``registers`` became the test that kills m50. m07 and m30 were waived
until their proofs in ``04ede18`` and ``40bc0f1``.

The timing changes rewrote the lines of m04 and m05 in ``chv_cnu.v``. m04
now widens the check-state read enable of the issue stage
(``is_valid & pipe_adv_front``), which took over from the decode stage. m05
now inverts the descriptor match of the gather that collects the first and
second minimum of each check, which replaced the segment-end select of the
scan. Both are killed by ``tb_cnu``. Seventeen other rows moved and were
given their new line numbers.

m28 (the forcing step of a negative base added to the prior instead of
subtracted) was named against ``search_random`` seed 1. With the restore
monitor reading ``sc_q``, that test passes with the fault in place. Of its
25 trials, 24 force from a non-negative base, and the one from
a negative base has a prior of zero, where the fault changes nothing.
``tb_vnu`` now forces a variable in a third of its sweeps, from both signs
of the base and with the prior -32, and checks Q of the forced lane, so it
became the row's test. It kills m28 on its own check and on
``q_follows_forcing`` of ``chv_vnu_sva``.

A unit's rows join CI in the same change in which its own tests first pass.
