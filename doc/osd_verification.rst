Ordered-statistics post-processor verification plan
===================================================

The post-processor testbench drives ``chv_osd_top`` through its four bus ports
and compares every result packet with a bit-exact transaction-level model. The
model is written from the post-processor interface specification alone. It
predicts every header field, the correction, the commit outcome and the cycle
bound of every job. A Python reference written independently of it supplies
the expected results of the case files, so two implementations are compared on
those jobs.

Testbench
---------

The testbench is class-based SystemVerilog without UVM and runs in the team
simulator and in Verilator, in both builds. The define ``CHV_OSD_SMALL`` on the
compile line selects the small build. The file list ``dv/osd/tb_osd_top.f``
holds the testbench and the bound checkers, and the RTL file list of the build
is placed in front of it.

===============================  ==============================================
File                             Contents
===============================  ==============================================
``dv/osd/chv_osd_if.sv``         port interfaces, cycle and reset counters
``dv/osd/chv_osd_tb_pkg.sv``     build constants and the classes below
``dv/osd/chv_osd_model.svh``     settings, table image and commit check, job
                                 model and cycle bound
``dv/osd/chv_osd_drivers.svh``   AXI4-Lite and AXI4 masters, job source and
                                 result sink
``dv/osd/chv_osd_env.svh``       monitor, scoreboard, coverage and host
                                 sequences
``dv/osd/chv_osd_tests.svh``     generators and tests
``dv/osd/tb_osd_top.sv``         clock, reset, ``chv_osd_top``, output checks,
                                 test selection and watchdog
===============================  ==============================================

A test is selected with ``+TEST=<name>`` and seeded with ``+SEED=<n>``. Every
test runs under a watchdog of ``+TIMEOUT=<cycles>`` (4,000,000 by default), and
a hang is reported as an error. A passing run ends with ``TEST PASSED``. A
failing run prints one ``ERROR`` line per finding, then ``TEST FAILED``, and
exits through ``$fatal``. An assertion of a bound checker fails the run in the
same way.

The test list kind ``osd`` runs this testbench. A line gives the kind, the
build, the test, the seed, the optional marker ``start=random`` and plusargs,
for example ``osd small cases 5 start=random +CASE=osd_bb72_r2_p010``. The
marker starts the post-processor from random two-state values, and without it
the simulator runs in four-state mode with no initial values.

Model
-----

The model class ``osd_model`` takes a job, which holds the beats of the
packet, the settings sampled at its first beat and a copy of the table in the
state it had then. It applies the rejection rules in their order, unpacks the
syndrome and soft values with the pad ignored, forms the residual, the ordered
list and the used prefix under ``R_MAX``, tests coverage, runs Gauss-Jordan
elimination on bit vectors of ``C_MAX`` bits, evaluates the candidates in
their numbered order and keeps the first of lowest cost. The result carries
every header field, the correction beats and the cycle bound B of the job.

The table class ``osd_table`` holds the pointer and check-index memories as the
host wrote them, including pad entries, and applies the dimension checks and
the column pass in the specified order. It gives the state, the error code and
``TABLE_ERR_LOC``. The scoreboard keeps the register map and applies every
register write in its perform cycle.

Scoreboard
----------

The monitor samples every port once per cycle in the order in which the block
sees events within a cycle: register writes performed in the previous cycle,
then s_axis beats, then table beats, then m_axis beats. A job's settings and
table state are therefore those before any write performed in its first-beat
cycle, and a table beat in the cycle of a first beat or a last result beat
finds a job in the block.

The scoreboard checks the following.

* Every result packet in order: tag on every beat, every header field, the
  correction beats, ``TLAST`` on the last beat only.
* ``H e = s`` on every success, recomputed from the packet as sent, and
  ``e = h`` on every status that carries h.
* The cycle bound of every job, from its take cycle ``T = max(t_in + 1,
  t_out + 1, M_MAX/8)`` to its last beat, less the cycles with m_axis valid
  high and ready low.
* Abort requests. A request performed in cycle P with ``T <= P`` and P before
  the header turns the expected result into a header with status aborted,
  which must be presented by ``P + 16``.
* Register reads against the register map, ``SLVERR`` on unmapped offsets,
  ``TABLE_STATUS`` and ``TABLE_ERR_LOC`` against the model's commit, and the
  check pass against its cycle bound.
* Write responses of the table port beat by beat, read bursts answered with
  zero data and ``SLVERR``, ``bid`` and ``rid``.
* ``s_axis_tready`` within a packet, and at most two jobs in the block.
* Counters, ``IRQ_STATUS``, ``STATUS`` and ``irq`` at quiet points.
* In the tests that poll, every read of ``STATUS``, ``IRQ_STATUS`` and the
  four counters while jobs are in flight, and ``irq`` in every cycle, against
  the values the scoreboard held in each cycle (see below).
* Ready, valid and ``irq`` low in reset and in cycle 0, and no unknown value
  on a ready, valid or ``irq`` output, or on a payload while its valid is high.

A test fails when results are missing at its end or when it checked no result.

In-flight register checks
~~~~~~~~~~~~~~~~~~~~~~~~~

The scoreboard records, at the end of every cycle, the ``STATUS`` bits, the
interrupt flags, the ``irq`` level and the four counters that the
specification gives for that cycle. A job buffer is counted from the job's
first beat through its last result beat, the core is busy from the take cycle
T through the last result beat, and a result is being sent from the first
cycle of its header. ``STATUS`` bit 8 follows each abort request from the
cycle after it, with the outcome decided from the header cycle seen on the
port.

The specification gives no read latency, so a read may return the value of
any cycle from the cycle before its address handshake through its data
handshake. Each ``STATUS`` field and each ``IRQ_STATUS`` bit is matched on its
own within that window, because no common sampling cycle is specified. The
``irq`` output must equal the OR of the enabled flags of one of the three
cycles before, which allows for the registered flag, the registered output and
a write that the monitor sees one cycle late. Both checks pause while a check
pass runs, because the scoreboard learns the end of a pass only when the test
reads ``TABLE_STATUS``.

An interrupt event and a write-one-to-clear of the same bit performed in the
same cycle leave the bit set.

Tests
-----

Every test runs in both builds, and some lines start from random two-state
values.

===================  ==========================================================
Test                 Contents
===================  ==========================================================
``smoke``            one small table, twenty jobs
``random``           four random tables, the first at the build's limits and
                     later ones smaller, so that pad entries of the larger
                     table remain, random settings, backpressure and gaps
``cases``            the jobs and settings of one case file (``+CASE``), with
                     the model compared against the Python reference's fields
                     and correction on every run
``commit_dims``      commits of N, M and E at zero, at the limit, just above
                     and far above, with a job after each
``commit_faults``    a table per fault code, refused commits and table writes
                     while a job is in the block and while the pass runs,
                     commit and abort in one write, rewrite after commit,
                     wrong burst kinds, read bursts, the register map
``bound_worst``      used columns of weight 16 at offsets 1 mod 4, every
                     h = 1, full rank with every used column flipped, and
                     rank-deficient variants with lambda 16
``after_fail``       a solvable job with fewer rows right after an unsolvable
                     one and after an uncovered one
``abort``            abort while idle, before the take, in the take cycle,
                     through the core, in the cycle before the header, while
                     the result is sent under backpressure, on a rejected job
                     and with a second job buffered, with ``STATUS`` bit 8
                     read after each
``abort_elim_end``   one job that reaches OSD-CS (C = C_u = 64, rank 46,
                     L = 8), sent once for every abort cycle from the sum of
                     its elimination, candidates, final check and result
                     terms before its unaborted header through two cycles
                     after it, so that one abort meets the end of the
                     elimination, with ``STATUS`` bit 8 read after each
``abort_cs_end``     a job chosen as for ``abort_elim_end``, sent once for
                     every abort cycle from its final check and result terms
                     plus 16 cycles before its unaborted header through two
                     cycles after it, so that one abort meets the end of the
                     candidate search, with ``STATUS`` bit 8 read after
                     each. Every run is followed by a rejected job and an
                     uncovered job, which have no final check, sent after a
                     final check started by the abort would have ended
``reset_start``      jobs in the first cycles after reset on checks spread
                     over the whole check-to-row map, without reloading the
                     table, and ``STATUS`` bit 4 during the map clear
``reset_traffic``    resets in mid-packet on s_axis, mid-burst on s_axi,
                     mid-result on m_axis and at random, each followed by an
                     access on every port from cycle 0
``traffic``          stray packets of wrong length, both job buffers full
                     under heavy backpressure, settings written in the cycle
                     of a first beat
``stale_cover``      a table in which check 0 lies only on columns 0 to 3.
                     An uncovered job and an unsolvable job with many rows
                     and columns 0 to 3 in their lists are each followed by
                     a job that leaves columns 0 to 3 above the threshold and
                     has check 0 in its residual, so it must end uncovered,
                     and by a solvable job with fewer rows. Each of the four
                     pairs is counted and required
``poll``             random jobs, settings, aborts, counter clears and
                     interrupt writes under backpressure, with ``STATUS``,
                     ``IRQ_STATUS`` and the counters read throughout and
                     ``irq`` checked in every cycle. Each of ``STATUS`` bits
                     0 to 3 and 8 must be seen set, and a counter above zero
``axil_order``       a read and a write presented in the same cycle (the read
                     of ``SETTINGS``, ``IRQ_ENABLE``, ``TABLE_N``,
                     ``IRQ_STATUS`` and ``CNT_JOBS_IN`` must return the value
                     before the write), and ``CONTROL`` writes with both
                     commit and abort, while idle and with a job in the core
``candidates``       soft values of close magnitudes on a rank-deficient
                     table, chosen by the model so that OSD-CS wins with a
                     single column, with a pair, and with a later candidate
                     of equal cost. Each of the three is counted in the
                     results and required
``interrupts``       each ``IRQ_STATUS`` bit set by its event with only that
                     bit enabled, ``irq`` and the flags checked after every
                     event, clears of one bit and of all, and a clear of
                     done or error aimed at the cycle of the last result
                     beat, with the beat released from the sink by the test
``rejections``       a job rejected with each of the twelve error codes,
                     including the weight fault one edge above
                     ``COL_WEIGHT_MAX`` after a commit at the limit, and
                     short packets whose ``TLAST`` falls on each syndrome
                     beat of a four-beat syndrome. Each code is counted in
                     the results and required
``table_corners``    bursts that run past the top of the table port's
                     address range, write responses held back, a commit
                     request performed in the cycle of a table beat, a
                     reset while a check pass runs and a second reset
                     during the map clear that follows, with the table
                     committed again from memory afterwards. The beat at
                     the commit and both resets are counted and required
===================  ==========================================================

The case file of a decoding window ends with the Z logical operators of the
window (each repeated over the rounds, one ``l`` line of N-bit words each) and
one ``figure`` line per order (lambda 0, 8 and 16 at a column limit of 64). A
``figure`` line holds the Python reference's counts of resolved, logical and
failed plain-BP failures in each build. The ``cases`` test takes the correction
of every result packet of a plain-BP failure and counts it as follows.

* Resolved: status success and a residual e xor t with even overlap with every
  logical.
* Logical: status success and an odd overlap with some logical.
* Failed: any other status.

The test prints one line per file and order that starts with ``FIGURES``. It
gives the shots, the plain-BP failures and the plain-BP logical errors of the
file, the three counts and two logical error rates over all shots. The plain-BP
rate counts the failures and the logical errors of plain BP. The BP+OSD rate
counts the plain-BP logical errors among the shots plain BP solved, plus the
logical and failed counts. A count that differs from the ``figure`` line is an
error. ``dv/py/osd_figures.py`` prints the same figures from the reference's
results in the file and fails when they differ from the ``figure`` lines.

Coverage
--------

Covergroups of the scoreboard sample every result (``result_cg``) and every
abort and reset (``event_cg``).

==================  ============================================================
Cover point         Bins
==================  ============================================================
status              each of the six statuses, crossed with backpressure
error code          none, the four job codes, the eight commit codes
lambda and L        0, 1 to 15, 16, above 16 (lambda) and 0, 1, 2 to 15, 16
C and C_u           0, low, high, ``C_MAX``
rank deficiency     none, 1 to 7, 8 and more
R_MAX overflow      list longer than the used prefix
candidate chosen    OSD-0, a single column, a pair
abort point         idle, take cycle, core, cycle before the header, result,
                    rejected job, buffered job
reset point         idle, s_axis packet, s_axi burst, m_axis result, map clear,
                    check pass, job in the core
==================  ============================================================

The tests also report the abort and reset points they reached and fail when a
point they aim at is missed.

Code coverage
-------------

``make coverage`` measures the post-processor together with the decoder
under Verilator and reports the two blocks apart. The post-processor's
figures count the files ``rtl/chv_osd_*.v`` over its own runs, which are the
``osd`` lines of both builds and the small build's runs of ``tb_osd_elim``.
As for the decoder, a line or branch arm is covered when any instance
reaches it in either build, so the figures are merged over both builds. The
target is 90 % of the lines and 90 % of the branches, summed over the files
after the exclusions. Every bin of ``result_cg`` and ``event_cg`` and every ``cover``
statement of the post-processor's bound checkers must be hit or excluded.
The bins are counted from Verilator's coverage data, because
``get_coverage()`` returns 0 there.

The coverage list takes every ``osd`` line of the small build, so a test
added to the test list is measured without an edit, and eleven short lines
of the large build. Both builds have the same 696 lines and 572 branch arms
in these files, so the large build adds instances but no source point. The
report lists, for information, the points that the instances of each build
leave unreached.

The tests ``rejections`` and ``table_corners`` were written for the points
that the other tests left: a short packet ending on a later syndrome beat,
a burst past the top of the table port, a held write response, a table beat
in the perform cycle of a commit, the codes ``M_RANGE``, ``E_RANGE`` and
``WEIGHT`` on a job, and resets during the check pass and the map clear.

=============================  ===============================================
Excluded                       Reason
=============================  ===============================================
``chv_osd_top``                instances and continuous assignments only,
                               which Verilator gives no line or branch points
``zero_ready`` else arm in     ``zero_ready`` decodes ``OUT_ZERO``, the state
``chv_osd_out``                of that arm, so it is always true there
status 3 and its two bins      an internal error needs a correction that
crossed with backpressure      fails the final check, which a working core
                               never sends (see `Not covered`_)
=============================  ===============================================

``make coverage`` on commit ``bfc2711`` gave the figures below, and the
target passed with all 148 runs. With two simulations at a time
(``COVERAGE_ARGS="--jobs 2"``, ``NPROC=4``) on this machine of 8 cores under
a load average of about 25, the whole target took 19.0 minutes. The
post-processor's part alone, 57 runs with its two coverage compiles, took
4.0 minutes in a separate run with ``--jobs 2``.

=========================  ==============  ===============
File                       Lines           Branches
=========================  ==============  ===============
``chv_osd_cs.v``           61/61           54/54
``chv_osd_elim.v``         125/125         94/94
``chv_osd_intake.v``       81/81           66/66
``chv_osd_out.v``          87/87           91/91
``chv_osd_regs.v``         61/61           54/54
``chv_osd_select.v``       151/151         92/92
``chv_osd_table.v``        39/39           64/64
``chv_osd_table_pass.v``   91/91           56/56
total                      696/696 (100%)  571/571 (100%)
=========================  ==============  ===============

Every bin of the two covergroups and all six ``cover`` statements of the
checkers were hit, apart from the three excluded bins. Note that the arm of
``chv_osd_out`` that selects status 3 after the final check counts as
reached, although no run sent an internal error. Its 12 hits are
evaluations before the first reset, while the state register holds its
random start value. A rerun of ``osd small cases 4`` from a random start
gave 6 such hits with no job reaching the final check, and from a zero start
none. Without them the branch figure would be 570 of 571.

Mutants
-------

Rows m31 to m46 of the mutant table ``dv/mutants/table.tsv`` belong to the
post-processor. Each is one changed RTL line, a deliberate test bug that is
applied only to a copy of ``rtl/``. The rows were drawn by
``dv/mutants/draw.py --draw osd`` on commit ``5a21106`` with a seed of their
own, 8 on control lines and 8 on datapath lines, from every
``rtl/chv_osd_*.v`` except ``chv_osd_top.v``. No line of ``chv_osd_out`` was
drawn. A row of ``chv_osd_elim`` must be caught by ``tb_osd_elim``, and every
other row by a test of kind ``osd`` in the small build. The rows run with the
decoder rows in ``make mutants``, and ``MUTANTS="m31 m32"`` selects rows.

``make mutants`` on commit ``f87f94f`` (``MUTANT_JOBS=2``) gave the following
results in 236 s, of which the three proofs of m36 took 176 s in one slot.
The tests named in the table passed on the unchanged copy.

=====  ==============  ========  ========  ====================  ==========
Row    Unit            Class     Operator  Test                  Result
=====  ==============  ========  ========  ====================  ==========
m31    ``osd_cs``      control   add       ``random 1``          killed
m32    ``osd_elim``    control   const     ``tb_osd_elim 1``     killed
m33    ``osd_elim``    datapath  eq        ``tb_osd_elim 1``     killed
m34    ``osd_intake``  control   cond      ``traffic 1``         killed
m35    ``osd_intake``  datapath  not       ``traffic 1``         killed
m36    ``osd_intake``  datapath  const     ``traffic 1``         equivalent
m37    ``osd_intake``  datapath  index     ``traffic 1``         killed
m38    ``osd_regs``    datapath  const     ``commit_faults 1``   killed
m39    ``osd_regs``    control   cond      ``commit_faults 1``   killed
m40    ``osd_select``  control   const     ``random 1``          killed
m41    ``osd_select``  control   const     ``random 1``          equivalent
m42    ``osd_select``  control   const     ``random 1``          equivalent
m43    ``osd_table``   datapath  not       ``commit_faults 1``   killed
m44    ``osd_table``   datapath  const     ``commit_faults 1``   killed
m45    ``osd_table``   control   not       ``commit_faults 1``   killed
m46    ``osd_table``   datapath  const     ``commit_faults 1``   killed
=====  ==============  ========  ========  ====================  ==========

Every test is a line of the small build, and the ``commit_faults`` line
starts from random two-state values. Four rows (m31, m35, m37 and m40) were
killed by a bound checker and the other nine by a testbench error.

Three rows survive every test, and each changes a value set in reset. m36
sets the tag registers of both job buffers to all ones in reset. m41 and m42
set ``local_valid_reg`` and ``place_valid_reg`` of ``chv_osd_select`` to 1
instead of 0 in reset, at the take and at a core abort. Each passes all 45
``osd`` lines of the small build with the fault in place (run on commit
``41df4d4``). A miter of ``chv_osd_top`` (m36) or of
``chv_osd_select`` (m41, m42) reached the 1,200 s limit of SymbiYosys while
its model was still being prepared, so each row is proved equivalent on its
faulty copy alone, by the checkers of ``dv/mutants/proofs/steps.tsv``:

* m41. Every read of ``local_valid_reg`` is gated by ``in_prefix``, and the
  state is never ``SEL_PREFIX`` in the cycle after a reset, take or abort.
  The next cycle writes the register from ``group_valid_reg``.
* m42. ``place_valid_reg`` is read by the list writes under ``in_pass`` and
  by ``build_start_reg``, which is read only in ``SEL_PASS`` (``pass_done``
  and ``build_start``). The state is not ``SEL_PASS`` in the two cycles after
  a reset, take or abort.
* m36. The tag is read only through ``job_tag``, by the header load of
  ``chv_osd_out`` (``header_load``). The top-level check shows that a header
  is loaded only when a first beat has written the head buffer since the
  reset. It runs with ``chv_osd_elim``, ``chv_osd_cs``, ``chv_osd_table`` and
  ``chv_osd_regs`` removed and their outputs free, under the assumption that
  a done pulse of the elimination or the search answers a start of its own
  that no abort has cancelled. Two further steps prove that assumption on
  ``chv_osd_elim`` and ``chv_osd_cs`` alone. Helper assertions on the job
  buffers, the select and result states and the output queue make the check
  inductive.

In m41 and m42 the reset value is harmless only because the select state
masks it. Both registers are cleared at reset, take and abort like the other
valid flags of the unit, so the rows call for no change of the RTL.
No post-processor row is waived.

Formal proofs
-------------

``make formal`` proves five units with SymbiYosys at reduced limits (``N_MAX``
and ``M_MAX`` 128, ``C_MAX`` 4, ``R_MAX`` 16). The intake proof shows that
jobs reach the head of the two job buffers in arrival order, once each, and
that no packet is written over a job still in the block. The result proof
shows that every take ends in one header and one last beat, with the taken
job's tag on every beat, the status of the job flow and the specified length,
and that the final check, the result, a rejected job and an aborted job end
within their terms of the cycle bound. The elimination proof shows the same
for the build and the elimination, and the candidates proof for the
candidates, with the order and the candidate count. The select proof shows
that the walk reads its first hard word in the cycle after the take, reads
every hard word once and makes one pointer read for every set bit below N,
that the take through the walk stays within the start and residual terms
together, and that the selection stays within its term. Every term of the
cycle bound is thus proved for its own unit, and their sum over a whole job is
checked in simulation only. The assumptions, sizes, engines, planted faults
and run times are listed in the formal proofs README, section
"Post-processor".

The same properties run as concurrent assertions in the bound checkers during
every ``osd`` test: arrival order at the intake (``oldest_at_head``) and at
the ports (``results_in_arrival_order``), the result, rejected and abort
terms and the final check term (``chv_osd_out_sva``), the build and
elimination terms (``build_bound``, ``build_in_progress``), the candidates
term (``candidates_bound``, ``candidates_in_progress``) and the bound of
every whole job (``job_within_bound``), which adds up the terms from the
pointer reads, the outcome and ``cand_count``.

Not covered
-----------

Internal errors cannot be provoked at the ports, so status 3 is checked only
for its absence. The exact cycle at which the check pass ends is not specified,
so no job starts while a pass may be ending, and ``irq`` and the commit flag
are not checked while a pass runs. The commit and refused flags are register
events that cannot meet a clear in one cycle, so only done and error are
cleared in the cycle of their event.
