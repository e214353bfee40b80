Chivilcoy-BP microarchitecture
==============================

The decoder core is a seven-stage row pipeline shared by seven units.
``chv_bt`` issues one table row per cycle and owns the valid bit and the
flags of every stage. Each unit keeps the stage registers of the data it
needs and loads them under the two advance enables that ``chv_bt`` drives.
``chv_top`` only connects the units; its wire names are the interface names
used below.

Units
-----

==============  ==============================================================
Unit            Contents
==============  ==============================================================
``chv_regs_q``  s_axil front end (``chv_axil_slave``), register file, job
                queue (4 entries, settings and tag), completion queue (8),
                counters, interrupt, commit request and refusal, submit
                checks, abort routing
``chv_code``    s_axi slave, edge-table memory, occurrence-flag memory, two
                prior buffers, check pass, row read and decode (IS and DE)
``chv_cnu``     working check-state memory, R_old reconstruction (RD),
                pairwise magnitude compares, R_new, new normalized check
                state and sign parities (SC), check-state write (WB)
``chv_vnu``     banked per-variable state in flops (posterior, pending,
                previous hard decision, unsatisfied touch, history), pending
                stall and write-to-read forward, Q and messages (RD), posterior
                update (WB), late flips, touch and history update (OS), last
                and best hard-decision arrays
``chv_synd``    s_axis intake and pairing, two syndrome buffers, syndrome
                gather (DE), per-check parities and sweep summary (PA),
                result formatter on m_axis
``chv_bt``      run controller: job start, initialization, sweep issue,
                stage valids, stall and hold (``chv_bt_pipe``), boundary
                decisions, slot map and list saves (``chv_bt_decide``),
                snapshot memory (``chv_bt_snap``), level stack
                (``chv_bt_search``), hard decision copies, result fields
``chv_osc``     offer filtering, K-best selection and the LFSR (search only)
==============  ==============================================================

Row pipeline
------------

======  ============  =========================================================
Stage   Cycle         Work
======  ============  =========================================================
IS      issue         ``chv_code`` reads the edge-table and flag memories and
                      ``chv_cnu`` the check-state memory at ``is_row``
DE      decode        memory outputs valid; ``chv_code`` decodes the row into
                      lane signals (combinational); ``chv_cnu`` registers the
                      check-state row; ``chv_synd`` gathers the syndrome bits
                      of the row's checks; ``chv_vnu`` maps lanes to banks
RD      read          ``chv_vnu`` checks pending bits, reads posteriors and
                      previous hard decisions through the read crossbar (or
                      the forward from WB), sets pending bits, forms Q;
                      ``chv_cnu`` forms ``rd_r_old``
SC      scan          ``chv_cnu`` compares the lanes of each check on
                      ``sc_q`` and forms R_new and the new check state
WB      write back    ``chv_cnu`` drives ``wb_r_new`` and writes the check
                      state;
                      ``chv_vnu`` writes ``sat8(Q + R_new)``, clears pending
                      bits, writes h(v) at last occurrences, finds late flips
PA      parity        ``chv_synd`` computes fast and exact parities and adds
                      the row's counts to the sweep summary
OS      offer         ``chv_vnu`` updates unsatisfied-touch bits from the exact
                      parities, presents offers at last occurrences and
                      shifts histories
======  ============  =========================================================

A row's stage register loads at the end of the cycle in which its stage
advances. ``pipe_adv_front`` advances IS, DE and RD. ``pipe_adv_back``
advances SC and WB. PA and OS always advance.

* ``rd_stall`` (from ``chv_vnu``, combinational in RD) is high when the RD row
  is valid, is not a parity-only row, and one of its active slots names a
  variable whose pending bit is set and that WB is not writing in this cycle.
* ``wb_hold`` (inside ``chv_bt``) is high when the WB row is the first row of a
  sweep and the previous sweep's decision has not yet been taken.
* ``pipe_adv_back = ~wb_hold`` and ``pipe_adv_front = pipe_adv_back &
  ~rd_stall``. A stall at RD sends a bubble into SC; a hold at WB sends a
  bubble into PA.

Data registers of a stage may load while the stage's valid bit is low. Every
consumer qualifies data with the stage valid from ``chv_bt``.

The posterior loop is two cycles. A row that reads a variable in RD at cycle
t writes it in WB at t + 2, and a dependent row can read it in RD at t + 2
through the forward. A dependent row directly behind its producer therefore
stalls one cycle, which is the 2W term of IC.

Same-row forward
~~~~~~~~~~~~~~~~

When the row in RD reads a variable that the row in WB writes in the same
cycle, ``chv_vnu`` takes the new posterior ``sat8(Q + R_new)`` of that WB
lane directly into the RD lane, through one select per RD lane, instead of
the value in the bank. h(v) is forwarded with it when the WB lane is the
variable's last occurrence. The write crossbar (lane to bank) only feeds the
bank write, so the posterior loop from ``wb_q_reg`` and ``wb_r_new`` to
``sc_q_reg`` passes a single 64-way select.

The select of each RD lane (whether a WB lane holds its variable, and which
one) is registered one cycle ahead, for the rows that the RD and WB registers
will hold in the next cycle:

==================  =================  ==========  ==========
``pipe_adv_front``  ``pipe_adv_back``  RD row      WB row
==================  =================  ==========  ==========
1                   1                  DE row      SC row
0 (stall)           1                  RD row      SC row
0                   0 (hold)           RD row      WB row
==================  =================  ==========  ==========

The choice follows the loads of the stage registers (``de_valid`` and
``sc_valid`` included), so the select always belongs to the lane registers
of RD and WB. Next to the row and the active bit of each bank, every stage
from RD to WB carries the lane that holds the bank (``*_bank_lane_reg``,
encoded in DE from the bank selects). The bank number of each RD lane picks
these three fields of the chosen WB row through a crossbar, and the lane
takes the forward when that bank is active and its row equals the lane's
row. This crossbar is smaller than a compare of every RD lane variable with
every WB lane variable.

The forward is used when WB holds a sweep row (``wb_valid & ~wb_parity``).
``pipe_adv_back`` is left out because RD never advances while WB is held.
Restored lanes take the snapshot. The row compare of each bank between RD
and WB is kept for the pending stall only.

Sweep boundary
~~~~~~~~~~~~~~

The last row of sweep j is in PA at cycle t. ``chv_synd`` registers the sweep
summary at the end of t and pulses ``sum_valid`` in t + 1. ``chv_bt`` takes
the boundary decisions in t + 1, combinationally from the summary, and acts
at the end of t + 1. The first row of sweep j + 1 is held in WB until that
cycle, so its write and the hard decision copies happen on the same clock
edge. The copies read the state before that edge. Sweep j + 1 is issued
directly behind sweep j, so only the one-cycle hold appears between sweeps.

The summary of sweep j carries two results. ``sum_unsat`` and ``sum_late``
belong to sweep j itself and serve only the fast path. ``sum_exact`` counts
the exact parities that sweep j evaluated on e_{j-1}, so it is X_{j-1}, and
every decision that depends on a count is taken for sweep j - 1 at this
boundary. In order:

1. Exact path. When sweep j is not the first of its phase and
   ``sum_exact`` is zero, the job ends with success and the last
   hard-decision array (e_{j-1}) is copied to the best array.
2. Fast path. When ``sum_unsat`` and ``sum_late`` are both zero, the job
   ends with success and the posterior signs (e_j) are copied to the best
   array.
3. Decision for sweep j - 1, when sweep j is not the first of its phase. A
   count below the job-wide minimum sets the minimum and copies the last
   array to the best array, and a count below the level minimum keeps the
   captured snapshot of sweep j - 1 and its list (see `Slot map and
   capture`_).

``copy_last`` then moves e_j into the last array on the same edge, because
the copies read the arrays before it. The summary of the first sweep of a
phase makes no decision, since its exact count belongs to the initial state
or to the previous phase's last sweep.

After the last sweep J of a phase, unless the job ended at its boundary, the
controller starts a parity-only pass. The pass summary's ``sum_exact`` is
X_J. It ends the job with success and e_J (still in the last array) when it
is zero, and otherwise takes the decision for sweep J as above. Plain BP
then either ends the job or starts the search, and a trial hands its result
to the search controller.

When a decision ends the job, the rows of the next sweep still in the
pipeline are dropped. Their pending bits stay set until the next job's
initialization clears every variable's state.

Scan stage
~~~~~~~~~~

The scan is inside the posterior loop, so it is built for depth. ``chv_vnu``
registers Q unsaturated, and ``chv_cnu`` forms the message magnitude
``min(|Q|, 31)`` and the sign from it, which takes the 6-bit clamp out of the
RD end of the loop. Every lane compares this magnitude with each lane up to 15
positions away in one level. Lanes of another check, inactive lanes and lanes
of invalid descriptors are masked out by static terms from the RD registers.
The lower lane wins a tie, so the lowest position of the check wins, as in a
scan. A lane that loses to no lane of its check is the check's first lane, and
a lane that loses to exactly one is its second lane.

R_new of a lane is the normalized magnitude of the check's first lane, or of
its second lane for the first lane itself, or ``norm(31)`` in a check of
weight one. Every lane magnitude is normalized in parallel with the compares,
which run on the magnitudes before normalization, so the positions and ties
are those of the specification. The sign of R_new is the lane's own sign, the
sign parity of its check and the check's syndrome bit added modulo 2, and it
selects the negated or the plain form of the magnitude. A lane of an invalid
descriptor gets 0.

The new check state takes pos from the first lane of each descriptor and
min1n and min2n from the normalized magnitudes of its first and second lanes
(``norm(31)`` as min2n in a check of weight one). The WB registers therefore
hold the row in its stored form, and the memory write and the same-row
forwards to DE and RD take it without further logic, which keeps the
normalization out of the posterior loop. The selected lanes are those of the
magnitudes before normalization, so min1n and min2n are norm(min1) and
norm(min2) of the specification. Every factor of the table also never
decreases, so a selection on normalized magnitudes would give the same
values, which ``dv/py/test_norm_order.py`` checks for every code over all
magnitudes of up to three lanes.

Interface signals
-----------------

Stage names give the cycle in which a signal is valid. "Comb." means driven
combinationally from the producer's registers or memory outputs in that
cycle; "reg." means driven from a register of the producer.

Pipeline control (from ``chv_bt``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==================  ========================  =====================================
Signal              To                        Meaning
==================  ========================  =====================================
``pipe_adv_front``  all                       IS, DE and RD advance (comb.)
``pipe_adv_back``   cnu, vnu, synd            SC and WB advance (comb.)
``is_valid``        code, cnu                 a row is issued; the memories are
                                              read when ``is_valid &
                                              pipe_adv_front``
``is_row``          code, cnu                 row index
``de_valid/_row``   cnu, vnu, synd            DE stage valid and row
``rd_valid/_row``   cnu, vnu                  RD stage valid and row
``rd_zero_r``       cnu                       first sweep of the job, R_old = 0
``rd_parity``       vnu                       parity-only row: no stall, no
                                              pending set
``sc_valid``        cnu, vnu
``wb_valid/_row``   cnu, vnu                  WB stage valid and row; a write
                                              happens when ``wb_valid &
                                              pipe_adv_back & ~wb_parity``
``wb_parity``       cnu, vnu                  parity-only row: no writes
``pa_valid``        vnu, synd                 PA stage valid
``pa_parity``       synd                      parity-only row: count exact only
``pa_last_row``     synd                      last row of its sweep or pass
``os_valid``        vnu, osc                  OS stage valid
``os_parity``       osc                       OS row belongs to a pass: it offers
                                              but does not step the LFSR
``os_first_row``    osc                       first row of its sweep or pass
``os_last_row``     osc                       last row of its sweep or pass
==================  ========================  =====================================

The parity-only pass issues rows 0 to W-1 with the parity flag after the
last sweep has reached its boundary, because its rows ignore pending bits.
Its rows read h(v) and the posteriors through the normal path, so they see
e_J and the final posteriors of sweep J. No posterior, check state, h(v),
history or pending bit is written. The touch bits are updated and offers are
made as in a sweep, and the rows are captured when the phase captures (see
`Slot map and capture`_).

Decoded row (from ``chv_code``, DE, comb.)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==================  ========================================================
Signal              Meaning
==================  ========================================================
``de_lane_var``     variable index of each slot, ``VAR_W`` bits a lane
``de_lane_valid``   slot is active (below the sum of the row's weights)
``de_lane_first``   slot is its variable's first occurrence in table order
``de_lane_last``    slot is its variable's last occurrence
``de_lane_desc``    descriptor index of the slot's check, ``DESC_W`` bits
``de_lane_pos``     position of the slot within its check, 4 bits
``de_desc_valid``   descriptor is valid
``de_desc_check``   check index of each descriptor, ``CHK_W`` bits
``de_slots``        number of active slots of the row
==================  ========================================================

The memory outputs hold while ``pipe_adv_front`` is low, so the DE signals
stay valid through a stall. Lane signals of inactive lanes are don't-care.

Messages
~~~~~~~~

==================  ============  ======  =============================================
Signal              From, to      Stage   Meaning
==================  ============  ======  =============================================
``rd_r_old``        cnu, vnu      RD      6-bit signed R_old per lane (comb.), zero
                                          when ``rd_zero_r``
``rd_desc_synd``    synd, cnu     RD      syndrome bit per descriptor (reg.)
``sc_q``            vnu, cnu      SC      9-bit signed Q per lane, not saturated
                                          (reg.)
``wb_r_new``        cnu, vnu      WB      6-bit signed R_new per lane (comb.)
``pa_hd_new``       vnu, synd     PA      hard decision after the update (reg.)
``pa_prev_hd``      vnu, synd     PA      h(v) read in RD (reg.)
``pa_late``         vnu, synd     PA      late flip per lane (reg.)
``os_check_unsat``  synd, vnu     OS      exact parity per descriptor (reg.), 1
                                          when e of the previous sweep leaves
                                          the check unsatisfied
==================  ============  ======  =============================================

``chv_cnu`` stores, per row, ``LANES`` R signs and per descriptor min1n,
min2n (5 bits each) and pos (4 bits), ``CS_ROW_W`` bits in all, in a
two-port memory of ``W_MAX`` rows read in IS and written in WB. The row is
registered at the end of DE, so R_old is formed from a register in RD and the
memory's access time stays off the posterior loop. Because a row can be read
again before its previous write lands (W of 4 or less, or a stalled row),
``chv_cnu`` replaces the row in DE and in RD by a WB write of the same row:
from a register for a write in the cycle of the read or during a stall, and
directly for a write in the cycle in which the row leaves DE or RD.

The row format below is also used by ``rd_snap_cs`` and ``wb_cs_old``, which
``chv_bt`` stores without decoding. Lane j is below ``LANES`` and descriptor d
below ``LANES/4``.

================================  =====================
Bits                              Field
================================  =====================
``[j]``                           R sign of lane j
``[LANES+14d+3 : LANES+14d]``     pos of descriptor d
``[LANES+14d+8 : LANES+14d+4]``   min2n of descriptor d
``[LANES+14d+13 : LANES+14d+9]``  min1n of descriptor d
================================  =====================

Bits of inactive lanes and descriptors are don't-care. In the job's first
sweep the row used in RD is all zeros, which decodes to R_old = 0 in every
lane.

Sweep summary (from ``chv_synd`` to ``chv_bt``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``sum_valid`` pulses one cycle after the last row of a sweep or of a
parity-only pass leaves PA. ``sum_unsat`` counts valid descriptors with fast
parity 1, ``sum_late`` the late flips, and ``sum_exact`` valid descriptors
with exact parity 1. For a parity-only pass only ``sum_exact`` is defined.
``sum_exact`` of sweep j, or of the pass after sweep j, is the exact count
X of the state before it (X_{j-1}, or X_j for the pass).

Initialization and copies
~~~~~~~~~~~~~~~~~~~~~~~~~

``chv_bt`` reads the job's prior buffer one bank row per cycle
(``prior_rd_en``, ``prior_rd_row``; buffer ``run_prior_buf``).
``prior_rd_data`` from ``chv_code`` holds ``LANES`` priors of variables
``row * LANES + lane`` one cycle later and holds while not read. ``chv_bt``
then pulses ``init_wr_en`` with ``init_wr_row``, and ``chv_vnu`` writes every
bank at that row: P = prior (-32 read as -31), pending 0, h = prior < 0,
touch 0, history 0. Rows 0 to ``ceil(N/LANES) - 1`` are initialized.

``copy_last`` copies every posterior sign into the last hard-decision array
at every sweep summary, ``copy_best_post`` copies them into the best array on
a fast-path success, and ``copy_best_last`` copies the last array into the
best array on an exact-path success and on every new job-wide minimum. All
take the values before the clock edge, so ``copy_best_last`` together with
``copy_last`` moves the older decision, e_{j-1}. A pass pulses neither
``copy_last`` nor ``copy_best_post``.
``chv_synd`` reads the best array as 64-bit words (``corr_word_addr``,
``corr_word`` comb.) while it sends the correction.

Jobs and results
~~~~~~~~~~~~~~~~

The job queue in ``chv_regs_q`` is four slots with a head and a tail. A
submit pushes the settings at the tail and pulses ``jobq_push`` with the slot,
tag and ``jobq_push_wait`` (the job needs a syndrome, it was not rejected at
submit). ``chv_synd`` keeps its own state per slot and orders waiting jobs by
their distance from ``jobq_head_slot``. ``abort_queued`` with ``abort_slot``
tells ``chv_synd`` that a queued job no longer waits.

``chv_bt`` starts the head job with a ``job_start`` pulse, which pops the
queue and ``chv_synd``'s slot, when the job queue is not empty, no job runs,
and the head is rejected (``jobq_head_err``), aborted
(``jobq_head_aborted``), failed at intake (``head_synd_err``) or has its
syndrome (``head_synd_ready``, buffer ``head_synd_buf``). The error codes'
priority is submit error, then intake error, then abort. ``run_active``
stays high from ``job_start`` until ``result_done``. ``run_decoding`` is high
from ``job_start`` until the result is handed over and names the job that an
abort of ``run_tag`` reaches. ``synd_release`` frees the job's syndrome
buffer when decoding ends or when a job starts without decoding.

``chv_bt`` offers the result with ``res_valid`` for one cycle, and ``chv_synd``
takes it in that cycle. No ready is needed, because ``chv_bt`` leaves its
send state only on ``result_done``, after the formatter's last beat, so the
formatter is free whenever a result is offered. ``chv_synd`` sends the header and, when ``res_corr`` is set, ``ceil(code_n/64)`` words of
the best array, then pulses ``result_done`` with the tag, status and error
code in the cycle after the last beat is accepted. ``chv_regs_q`` pushes the
completion record and counts. ``result_busy`` is high while a packet is
being sent.

``abort_run`` is a pulse from ``chv_regs_q`` when an ``ABORT`` write names
``run_tag`` while ``run_decoding``. ``chv_bt`` ends a job in initialization at
once, a decoding job at its next sweep or pass summary after that summary's
decisions, and a job between a pass and the launch of a trial at once, before
the trial is counted. The result carries the correction only when the
job-wide minimum has been set, that is when at least one sweep of the job
was decided; otherwise the best array still holds the previous job's result
and ``res_corr`` is clear.

Performance pulses from ``chv_bt``: in the decision cycle of every sweep,
``perf_sweep`` pulses with ``perf_cycles`` (the sweep's cycles from the issue
of its first row to the issue of its last row, plus one) and ``perf_slots``
(the active slots of its rows). Rows and cycles of a sweep dropped at the end
of a job are never reported.

Check pass
----------

``chv_code_check`` runs the check pass with the edge-table read port to
itself. It issues at most one row a cycle, forward from row 0 and, when the
table passes, backward from row W - 1, through five register stages.

======  ==================================================================
Stage   Work
======  ==================================================================
A       table row at the memory output, descriptor walk over the check
        seen bits (forward pass only)
L       row registered, prefix sum of the weights, the checks that need no
        pass state (weight, overflow, check range, variable range, bank)
B       bank crossbar of the row's variables
S       variable and layer seen bits read and set, totals, fault select in
        the order of the fault table
C       occurrence flags and descriptor starts written
======  ==================================================================

In the forward pass a row stays in A for one cycle per descriptor up to its
last valid one. Each cycle reads the seen bit of one check index and sets
it, so the ``M_MAX`` seen bits have one read port and one write port whatever
``CPW`` is. While A holds a row, no row is issued, and the table memory keeps
its read data because it is not read. Rows are walked in table order, one
descriptor after the other, so the first seen bit found set is the first
repeat in table order, including a repeat within the row. Its descriptor
index travels with the row to S, where it ranks below the weight, overflow
and range faults of the row and above its variable and layer faults.

A fault found in S sets the result and drops the faulty row and every row
behind it, so a failing table writes the flags of the rows before the fault
only, and ``finish`` follows in the next cycle. The pass state is cleared in
one cycle before the forward pass. The seen bits are flops and not a
``chv_ram_1p`` store. At 2,048 bits the wrapper would give flops as well, but
without that clear, so each commit would need a clear loop or a generation
count. The commit time of the interface specification follows from these
rules.

Memories
--------

================  ============================================  ======  ==========
Memory            Organization (large build)                    Ports   Unit
================  ============================================  ======  ==========
edge table        320 rows of 64 slot indices, 16 descriptors   1P      chv_code
                  and the layer end
occurrence flags  320 rows of per-slot flags and check starts   1P      chv_code
priors            2 x 64 rows x 384 bits                        1P      chv_code
check state       320 rows x 288 bits                           2P      chv_cnu
snapshots         6 x 320 rows x 800 bits                       1P      chv_bt
per-variable      64 banks x 64 rows x 19 bits, flops           --      chv_vnu
syndromes         2 x 2048 bits, flops                          --      chv_synd
hard decisions    2 x 4096 bits, flops                          --      chv_vnu
check pass state  2 x 4096 + 2048 seen bits, flops              --      chv_code
================  ============================================  ======  ==========

Memories sit behind ``chv_ram_1p`` and ``chv_ram_2p``. Both have a read
latency of one cycle and hold their read data while not read. The two-port
wrapper gives undefined data for a read and write of one address in one
cycle.

Snapshots and search
--------------------

The snapshot memory is one ``chv_ram_1p`` of ``(SNAPSHOTS + 2) * W_MAX``
rows in ``chv_bt_snap``. Physical slot s, row r is at address ``s * W_MAX +
r`` and holds the check-state row and the ``LANES`` posteriors that a sweep
or pass read in RD for row r (``CS_ROW_W + 8 * LANES`` bits). Only the
posteriors of first-occurrence lanes are used again. Because every variable
is read at its first occurrence before any row writes it, the rows that sweep
j + 1 (or the pass after sweep j) reads are exactly the state at the end of
sweep j.

Slot map and capture
~~~~~~~~~~~~~~~~~~~~

``chv_bt_decide`` keeps a slot map in flops: one physical slot number for
each search level 0 to ``SNAPSHOTS - 1`` and for two spares. The map is a
permutation of the physical slots and changes only by a swap.

A phase captures when the search is on and, for a trial at level d, when d +
1 is below the depth. The level being built is level 0 in plain BP and level
d + 1 in a trial at level d. Every sweep of a capturing phase except its
first, and the pass that ends it, writes the state of the sweep before it
into one spare, row by row in WB, from ``wb_cs_old`` (``chv_cnu``, the
check-state row used in RD, carried to WB) and ``wb_post_old`` (``chv_vnu``,
the posteriors read in RD before any forcing, carried to WB). The two spares
are used in turn, switching at every summary.

The summary that decides a sweep comes after the last row that captured it,
so the spare is complete when it is decided. When the decision finds a count
below the level minimum (the plain-BP minimum, or the trial minimum that
starts at U_d), the spare and the slot of the level being built swap places
in the map, and the old level slot becomes the spare. Otherwise the spare is
free again at once. The first row of the next sweep writes in the summary
cycle itself, into the other spare, whose previous sweep was decided one
summary earlier. A free spare is therefore always available and capture
writes are never held, on tables of any length.

No capture writes a level slot or a spare that holds an undecided sweep of
another summary. The bound checker ``chv_bt_sva`` tracks, for every physical
slot, the summary that decides its content and checks both rules, the
permutation and that the map changes only by a swap.

The large build needs 1,920 rows, which fit the 2,048 rows of the macros
that the 1,280 rows of four slots already took. The small build needs 2,048
rows instead of 1,024.

Restore
~~~~~~~

The first sweep of every trial reads the physical slot of its level in IS
(address valid with ``is_row``, read when ``pipe_adv_front`` is high). The
read data is registered at the end of DE with the other DE to RD registers,
and ``chv_bt`` drives ``rd_restore`` with ``rd_snap_cs`` and
``rd_snap_post`` from these registers in RD. A row held in DE keeps its data
because the memory output holds until the next read, and only an advance of
IS reads it.

``chv_cnu`` takes R_old from ``rd_snap_cs`` instead of the working memory.
``chv_vnu`` takes the posterior of every first-occurrence lane from
``rd_snap_post`` instead of the bank, and the pending check ignores those
lanes.

A restore sweep never captures, and the pipeline drains between phases, so
the restore read in IS never meets a capture write in WB and the single port
is enough. For the same reason no pending bit is set when a restore sweep
starts.

Forcing
~~~~~~~

In a trial's first sweep, ``rd_force_en`` is high and ``force_var`` and
``force_prior`` name the candidate and its prior, read through the prior port
before the launch. At the candidate's first-occurrence lane ``chv_vnu``
replaces the restored posterior P by ``sat8(P + f - force_prior)``, with f =
31 when P is negative and -31 otherwise. The captured value is the one
before forcing.

Candidates
~~~~~~~~~~

At every slot in OS, ``chv_vnu`` sets the touch bit of the slot's variable to
the exact parity of the slot's check (``os_check_unsat``), ORed with the
stored bit unless the slot is the variable's first occurrence. At a last
occurrence a variable whose new touch bit is set offers itself with the
number of ones in the newest ``job_window`` bits of its history as stored,
before the sweep's own flip is shifted in. Sweep rows then shift the
history. Pass rows update the touch bits and offer in the same way but leave
the history alone, and h(v) is written only by sweep rows in WB. A row's
writes land before the next row reaches OS, so OS needs no bypass.

``chv_osc`` receives the offers of every row in OS (``os_offer``,
``os_offer_var``, ``os_offer_count`` from ``chv_vnu``; valid, parity,
first-row and last-row flags from ``chv_bt``) and pulses ``list_valid`` nine
cycles after the last row of a sweep or pass is in OS, with the ranked list
of that sweep or pass. The LFSR steps after every sweep row and holds during
a pass, whose offers all take the value it holds. The list made during
sweep j + 1, or during the pass after sweep j, belongs to sweep j.

``chv_bt_decide`` keeps a queue of list saves in summary order, one entry
per summary, marked when that summary's decision kept its spare. The list
that arrives for a marked entry is written to the level being built. Lists
of first sweeps and of sweeps that are not kept are dropped. A job start
clears the marks but not the entries, because the list of the summary that
ended the previous job can arrive after the next job has started. That list
then meets its own unmarked entry and is dropped. ``seed_load``
loads the LFSR at job start. ``forced_mask`` and ``forced_var`` hold the
candidates forced on the current path and are stable during a sweep and its
pass.

Offers of forced variables are dropped in OS. A row's offers are then sorted
in pipelined stages with one merge level each (a merge level compares 21-bit
ranks and selects one-hot), so the sort takes a new row every cycle.

=====  ==================================================================
Stage  Work
=====  ==================================================================
0      ranks formed from the offers kept in OS, sorted runs of 2
1      sorted runs of 4
2      sorted runs of 8
3      lists of 16
4, 5   merge tree of the lists to the row list, one level a stage
6      row list merged into the running list (the only loop, one cycle)
7      list of the first ``job_k`` entries formed from the running list
=====  ==================================================================

The list registers load at the end of stage 7. With 16 lanes there is one
list of 16 per row, so stages 4 and 5 are left out and the list passes two
more registers after it is formed. The list latency is therefore the same in
every build. Sweeps of one row are still at least two cycles apart, because
the row reads the variables that the same row of the previous sweep writes
and stalls one cycle in RD behind it. At most five list saves are therefore
pending in ``chv_bt_decide``.

Search controller
~~~~~~~~~~~~~~~~~

The level stack in ``chv_bt_search`` holds per level the base count, the
list (up to 16 variables), its length and the next candidate index. After
the pass that ends plain BP with the search on, and after the pass of every
trial that does not succeed, the controller waits until every list save has
landed, pushes a level when the trial has a best sweep and the next level is
below the depth, and pops every exhausted level, one cycle per level. It
stops when level 0 is exhausted or the budget is spent. Otherwise it raises
``trial_ready`` with the next candidate and waits. ``chv_bt`` reads the
candidate's prior (two cycles) and then asserts ``launch``, which counts the
trial, moves the candidate index and starts the first sweep. An abort while
the candidate waits ends the job without counting the trial.
