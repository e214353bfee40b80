Ordered-statistics post-processor microarchitecture
===================================================

The post-processor is a chain of phase units around one job at a time. The
intake fills two job buffers, and the core takes the oldest complete job and
passes it through the residual walk and the selection (``chv_osd_select``),
the build and the elimination (``chv_osd_elim``), the candidates
(``chv_osd_cs``) and the final check and result (``chv_osd_out``). Each phase
starts on a one-cycle pulse from the phase before it, and the result's last
beat frees the core and the job's buffer. ``chv_osd_top`` only connects the
units, which hold their own RAM wrappers, and its wire names are the interface names used
below. Widths are the names of ``chv_osd_defs.vh`` without the ``CHV_OSD_``
prefix.

Units
-----

====================  ==========================================================
Unit                  Contents
====================  ==========================================================
``chv_osd_regs``      s_axil front end (``chv_axil_slave``), register file,
                      settings, commit and abort request pulses, status,
                      counters, interrupt
``chv_osd_table``     s_axi slave, pointer and check-index memories, commit,
                      the column-read port, and the check pass in
                      ``chv_osd_table_pass``
``chv_osd_intake``    s_axis intake, length check and drain, two job buffers
                      (syndrome, hard decisions, soft values, histogram,
                      settings, tag, error), buffer order
``chv_osd_select``    job control (take, core busy, abort decision), residual
                      register, hard-decision scan, histogram prefix,
                      counting sort, list
``chv_osd_walk``      column walk (pointer read, span FIFO, check words,
                      toggles), one instance in select and one in out
``chv_osd_elim``      check-to-row map and its clear, build, covered flags,
                      elimination array, Gauss-Jordan steps, rank and
                      consistency
``chv_osd_cs``        capture of the free columns, candidate generation, cost
                      tree, best candidate
``chv_osd_out``       correction bitmap, x test and column FIFO of the final
                      check, result formatter on m_axis
``chv_osd_top``       instances and wiring
====================  ==========================================================

Job flow
--------

==================  ===============  =========================================
Pulse               From, to         Meaning
==================  ===============  =========================================
``job_take``        select, all      the core takes the head job (cycle T)
``reject_start``    select, out      the job taken is rejected, send its
                                     header
``build_start``     select, elim     the list is complete
``elim_done``       elim, cs, out    build or elimination ended, with
                                     ``elim_outcome``
``cs_done``         cs, out          the best candidate is known
``header_load``     out, select      beat 0 of the header enters the m_axis
                                     register in this cycle
``result_done``     out, all         the last result beat is sent in this
                                     cycle
``core_abort``      select, all      an abort request took effect
==================  ===============  =========================================

``chv_osd_select`` takes the head job when it is idle, the map clear has
ended and ``job_ready`` is high, so ``job_take`` is high in exactly cycle T
of the specification. A rejected job goes from the take to ``reject_start``
in the same cycle, and ``chv_osd_out`` loads its header at the end of T.
Otherwise ``r`` is loaded from ``job_synd`` at the end of T, and the walk
starts in T + 1.

``elim_outcome`` is 0 for a consistent system, 1 for uncovered and 2 for
unsolvable. ``chv_osd_cs`` starts on ``elim_done`` with outcome 0, and
``chv_osd_out`` starts its header on ``elim_done`` with a failure, or its
final check on ``cs_done``.

The abort decision is in ``chv_osd_select``. A flag ``live`` is set at the
take of a job that is not rejected and cleared by ``header_load`` and
``result_done``. ``core_abort`` is ``abort_req & (live | (job_take &
~job_rejected))``, combinational in the perform cycle, and it is also
``abort_taken`` to ``chv_osd_regs``. ``chv_osd_out`` loads an aborted header
instead of any other in a cycle with ``core_abort``, so an abort in the cycle
before the header is presented still wins. Every other unit returns to idle
at ``core_abort`` and drops its reads in flight. ``chv_osd_out`` loads the
aborted header within two cycles, well inside the 16 of the specification.

Head job (from ``chv_osd_intake``)
----------------------------------

The head is the oldest job in the block. Its fields are stable while
``job_ready`` is high, from the cycle after its ``TLAST`` is taken until
``result_done``, so the core reads them there and keeps no copy.

====================  ================  ==========================================
Signal                Width             Meaning
====================  ================  ==========================================
``job_ready``         1                 the head job's packet is complete
``job_buffer``        1                 buffer of the head job
``job_tag``           ``TAG_W``         tag
``job_rejected``      1                 the job is rejected
``job_error``         ``ERR_W``         its error code
``job_threshold``     ``THRESH_W``      settings sampled at the first beat
``job_col_limit``     ``LIMIT_W``
``job_lambda``        ``LAMBDA_W``
``job_synd``          ``M_MAX``         syndrome, bits at or above M zero
``job_hist``          ``BINS*HIST_W``   count of variables per reliability,
                                        bin b in bits ``[b*HIST_W +: HIST_W]``
``sel_hard_rd_en``    1, in             read of the head job's hard decisions,
                                        from select (walk)
``sel_hard_rd_word``  ``HARD_WORD_W``,  word index, 64 variables a word
                      in
``out_hard_rd_en``    1, in             the same read from out (result)
``out_hard_rd_word``  ``HARD_WORD_W``,
                      in
``hard_rd_data``      64                one cycle after the read, held until
                                        the next read
``soft_rd_en``        1, in             read of the head job's soft values,
                                        from select
``soft_rd_word``      ``SOFT_WORD_W``,  word index, 8 variables a word
                      in
``soft_rd_data``      64                one cycle after the read
====================  ================  ==========================================

``chv_osd_intake`` also drives ``block_busy`` (a job is in the block),
``buffers_used`` (2 bits), and the pulses ``first_beat`` and ``drained`` to
``chv_osd_regs``. It takes ``result_done`` as the release of the head buffer.

The intake state machine has the states ``IN_BOUNDARY``, ``IN_SYND``,
``IN_SOFT`` and ``IN_DRAIN``. At the first beat it allocates the free buffer
(buffers are filled in turn), samples the tag, the settings, the table state
and its error code, and decides rejections 1 and 2. It also clears the
buffer's syndrome flops and histogram while it writes the first syndrome word,
and syndrome beats are written with the pad bits cleared. Each soft beat is
written into the soft RAM, its eight sign bits into the hard RAM and its eight
bins into the histogram, with lanes at or above N taken as 0 and left out of
the histogram. A soft beat that starts a hard word writes the whole word, with
zero above its own byte, and the other beats write their byte under a mask.
No stale bit at or above N is then left in the syndrome or the hard decisions
that the walk and the correction read. The
histogram update is pipelined in three stages (the lane reliabilities, then
a count of up to eight per bin, then the count added to the bin) and is
complete at the end of the second cycle after ``TLAST``. ``job_ready`` rises
in the cycle after ``TLAST``, so ``job_hist`` must not be read before
``T + 2``. The select and out read requests of the hard RAM never overlap, and
the intake merges them onto the one RAM port.

Column-read port (``chv_osd_table``)
------------------------------------

The pointer memory is split into an even and an odd bank of 64-bit words,
word a in bank ``a mod 2`` at address ``a/2``, with word ``N_MAX/4`` (which
holds pointer ``N_MAX``) in a register. Pointers ``p_j`` and ``p_{j+1}`` lie in
the same or in adjacent words, so one read of both banks returns both. The
check-index memory is one RAM of ``E_MAX/4`` words.

Three units use the port, each with its own request signals, and the data
outputs are shared. The phases never overlap, so no two units request in one
cycle, and a bound checker asserts it. The check pass uses the same RAMs only
while no job is in the block, and the core reads the table only for jobs that
are not rejected, which need a committed table.

====================  ================  ==========================================
Signal                Width             Meaning
====================  ================  ==========================================
``<u>_ptr_rd_en``     1, in             read pointers j and j + 1
``<u>_ptr_rd_col``    ``VAR_W``, in     column j
``<u>_chk_rd_en``     1, in             read a check word
``<u>_chk_rd_word``   ``CHK_WORD_W``,   word index, edges ``4a`` to ``4a+3``
                      in
``ptr_rd_start``      16                ``p_j``, one cycle after the read
``ptr_rd_end``        16                ``p_{j+1}``
``chk_rd_data``       64                check word, one cycle after the read
====================  ================  ==========================================

``<u>`` is ``sel``, ``elim`` or ``out``. The table also drives ``code_n``
(``N_W``), ``code_m`` (``M_W``), ``table_state`` (2), ``table_error``
(``ERR_W``), ``table_err_loc`` (16), ``table_refused`` (1) and the pulses
``commit_done`` and ``commit_refused``. It takes ``table_n``, ``table_m``,
``table_e``, ``commit_req`` and ``block_busy``. ``code_n`` and ``code_m`` go
to intake, select and out, and ``table_state`` and ``table_error`` also to
intake, which samples them at a first beat. ``table_error`` is the code a job
is rejected with in the current state: the fault when failed,
``NOT_COMMITTED`` when not committed or while the check pass runs, and zero
when committed. ``chv_osd_regs`` shows zero in ``TABLE_STATUS`` while the pass
runs. ``block_busy`` is high in the cycle of a packet's first beat, so that a
commit request or a table write beat in that cycle is refused.

The table's state machines are ``TBL_IDLE``, ``TBL_DIMS`` and ``TBL_PASS`` for
the commit, ``WR_ADDR``, ``WR_DATA`` and ``WR_RESP`` for write bursts, and
``RD_ADDR`` and ``RD_DATA`` for read bursts. The pass walks the columns in
order with the pointer reads running ahead of the word reads through an
eight-entry column FIFO, and a pointer fault travels down the word pipeline
as a token, so faults leave it in column order. Each word
compares its up to four checks with M and with the up to 15 earlier checks of
the column held in registers, and reports the first fault in edge order. A
column takes ``max(W_j, 1)`` cycles.

Residual and selection (``chv_osd_select``)
-------------------------------------------

States: ``SEL_IDLE``, ``SEL_WALK``, ``SEL_PREFIX``, ``SEL_PASS``,
``SEL_HOLD``. ``SEL_HOLD`` lasts from ``build_start``, from the take of a
rejected job or from ``core_abort``, until ``result_done``. ``core_busy`` is high outside
``SEL_IDLE``.

The walk is three decoupled stages with two-entry FIFOs between them:

=====  ===========================================================  =======
Stage  Work                                                         Latency
=====  ===========================================================  =======
scan   Reads the hard RAM one word a cycle. A word with set bits    1 + 1
       stays while its lowest set bit is taken, one index a cycle.
       A zero word is passed over as it arrives.
ptr    Reads ``p_j`` and ``p_{j+1}`` of the next index.             1
word   Takes the next column in a boundary cycle, then reads its    1 + 2
       check words, one a cycle. Edges outside ``[p_j,
       p_{j+1})`` are masked, up to four check indices are
       registered, and their bits of ``r`` are toggled from
       one-hot decodes.
=====  ===========================================================  =======

The ptr and word stages are the column walk (``chv_osd_walk``), which
takes its columns from the index FIFO. It runs in ``SEL_WALK`` and is
flushed at the take and at ``core_abort``, so the held word is forgotten
between jobs. The walk ends when the scan has passed word ``ceil(N/64) - 1``,
the index FIFO is empty and the column walk is idle. The word stage is the
slowest and never waits for more than the scan's own time, which gives the
residual term.

``SEL_PREFIX`` turns ``job_hist`` into 128 start offsets, eight bins a cycle
over 16 cycles, with a running sum. Each group of eight bins passes three
registers: the bins clamped to ``C_MAX``, their exclusive prefix in three
doubling levels, and the offsets written with the running sum added. Offsets saturate at ``C_MAX``, because
no list position at or above ``C_MAX`` is kept. It also forms the eligible
count (bins up to the threshold) and ``C = min(eligible, column limit)``.
The prefix follows the walk, which ends at ``T + 3`` at the earliest, so
the histogram is always complete.

``SEL_PASS`` reads the soft RAM one word a cycle and places eight variables
a cycle:

=====  ================================================================
Stage  Work
=====  ================================================================
S1     soft word from the RAM
S2     reliabilities (-128 as 127), bins, lane valid (index below N and
       reliability at most the threshold) and each lane's rank among the
       lower lanes of the same bin
S3     position as the bin's offset plus the rank, and each bin's offset
       advanced by its lane count
S4     index and reliability written into the list by lanes with position
       below C
=====  ================================================================

``build_start`` pulses when the last word has left S4. The walk and the
final check never toggle ``r`` in the same cycle, so the two sets of four
toggles share one decode. The list is in flops,
``C_MAX`` entries of ``VAR_W + REL_W`` bits, with three combinational read
ports:

====================  ================  ==========================================
Signal                Width             Meaning
====================  ================  ==========================================
``list_a_index``      ``COL_W``, in     from elim
``list_a_var``        ``VAR_W``         variable of the entry
``list_a_rel``        ``REL_W``         its reliability
``list_b_index``      ``COL_W``, in     from cs
``list_b_rel``        ``REL_W``
``list_c_index``      ``COL_W``, in     from out
``list_c_var``        ``VAR_W``
``list_count``        ``C_W``           C, valid from ``build_start``
``eligible_count``    ``HIST_W``        valid from ``build_start``
``residual``          ``M_MAX``         ``r``, to elim
``res_toggle_valid``  4, in             from out, toggle up to four checks
``res_toggle_check``  ``4*CHK_W``, in
``residual_zero``     1                 ``r`` is zero, two cycles after the
                                        last toggle
====================  ================  ==========================================

Column walk (``chv_osd_walk``)
------------------------------

The column walk turns a stream of columns into toggles of their checks in
``r``. Select and out each hold one instance, and the two instances differ
only in their run enable, flush and column source. A column is taken from the source
when the span FIFO and the pointer read in flight leave room for it, and its
pointers ``p_j`` and ``p_{j+1}`` arrive in the next cycle. The span FIFO
holds two columns. The word stage takes the next span in a boundary cycle,
then reads its check words one a cycle, masks the edges outside ``[p_j,
p_{j+1})`` and registers up to four check indices with their valid bits.

The word stage keeps the index of the last check word it read, and the RAM
holds that word on ``chk_rd_data`` because no other unit reads the table
while a walk runs. When a column's first word is that word, the boundary
cycle applies it with the new column's mask instead of reading it again, so a
word shared by consecutive columns is read once. A column then takes one
boundary cycle plus one cycle for every word not already held, at most
``W_j + 1``. An empty column takes one boundary cycle.

====================  ================  ==========================================
Signal                Width             Meaning
====================  ================  ==========================================
``run``               1, in             walk enable, dropped only with a flush
                                        or while the walk is idle
``flush``             1, in             empties the FIFO and the stages and
                                        forgets the held word
``col_valid``         1, in             the column source is not empty
``col_pop``           1                 column taken, and its pointer read
``ptr_rd_start``      16, in            ``p_j``, the cycle after ``col_pop``
``ptr_rd_end``        16, in            ``p_{j+1}``
``chk_rd_en``         1                 check word read
``chk_rd_word``       ``CHK_WORD_W``
``chk_rd_data``       64, in            four 16-bit fields, a cycle after the
                                        read
``tog_valid``         4                 checks to toggle in ``r``
``tog_check``         ``4*CHK_W``
``idle``              1                 no pointer read in flight, FIFO and
                                        stages empty, no toggles
====================  ================  ==========================================

====================  ======================  ===============================
Instance              ``run``                 ``flush``, column source
====================  ======================  ===============================
``u_select.u_walk``   ``SEL_WALK``, no abort  take or abort, index FIFO
``u_out.u_walk``      ``OUT_XPASS``, no       reset, abort or a state other
                      abort                   than ``OUT_XPASS``, column FIFO
====================  ======================  ===============================

Build and elimination (``chv_osd_elim``)
----------------------------------------

States: ``ELIM_CLEAR_MAP``, ``ELIM_IDLE``, ``ELIM_BUILD``,
``ELIM_ROLLBACK``, ``ELIM_COVER``, ``ELIM_SEARCH``, ``ELIM_APPLY``,
``ELIM_CONSIST``.

``ELIM_CLEAR_MAP`` follows every reset and writes zero to the ``M_MAX/8``
map words, one a cycle, then raises ``clear_done``. The map is one
``chv_ram_1p`` of ``M_MAX/8`` words of 64 bits, with the row of check c in
byte ``c mod 8`` of word ``c/8``, written under a byte mask.

``build_start`` clears the array, the augmented column, the row pivot flags,
the column pivot flags and the covered flags in one cycle. The columns are
taken in list order. For column k, ``list_a_var`` gives the pointer read.
The column's first check word is read in the cycle the pointers arrive, and
each later word in the B1 cycle of the previous word's last check. The B0
after a read takes its check straight from ``chk_rd_data`` and keeps the word
in a register for the word's other checks. A column then takes ``2*w_j + 2``
cycles, with its checks handled one every two cycles:

=====  ================================================================
Cycle  Work
=====  ================================================================
B0     The map word at ``c/8`` is read, and ``r_c`` and c are registered.
B1     The entry is byte ``c mod 8``. It is valid when it is below the rows
       used and ``row_check[entry]`` equals c. Otherwise a new row is taken,
       with its map byte, ``row_check``, augmented bit ``r_c`` and covered
       flag written, and the rows used count it.
B2     Array bit (row, k) is set from a registered one-hot row and column.
=====  ================================================================

The map is read in B0 and written in B1, so the next check's read follows
the write. A check that needs a new row when ``R_MAX`` rows are used ends
the build. ``ELIM_ROLLBACK`` then restores the rows used to their value at
the start of the column and clears the covered flags of the column's new
rows, one a cycle from ``row_check``. Map entries and array bits left by the
column point at rows at or above the rows used, or lie in columns at or
above the columns used, and nothing reads them. ``ELIM_COVER`` reduces
``residual & ~covered`` in two registered levels of OR and ends the job as
uncovered when it is not zero.

The array is ``R_MAX`` rows of ``C_MAX`` bits in flops and the augmented
column a separate ``R_MAX`` bits. During the elimination every step rotates
every row left by one position, so column k is at position 0 at step k and
no column is ever selected by a multiplexer. Step k takes two cycles:

================  ==============================================================
State             Work
================  ==============================================================
``ELIM_SEARCH``   Candidate rows are those below the rows used, without a
                  pivot, with a 1 at position 0. The lowest candidate of each
                  group of 16 rows is found, and the one-hot groups, their any
                  flags and ``list_a_rel`` of entry k are registered.
``ELIM_APPLY``    The lowest group gives the pivot one-hot. The pivot row and
                  its augmented bit are selected by AND-OR and added to every
                  other row with a 1 at position 0, and every row rotates. The
                  pivot row's flag and reliability are set, the column pivot
                  flag enters the rotating column flags and the rank counts.
================  ==============================================================

``ELIM_CONSIST`` reduces ``~row_pivot & aug & rows_mask`` in two registered
levels and pulses ``elim_done``.

After the last step, position 0 holds list column ``C_u mod C_MAX``. Each
later rotate pulse moves the array and the column flags on by one position,
so ``C_MAX`` pulses bring every column past position 0 once, in list order
from that column and around, and return the array to where it was.

====================  ================  ==========================================
Signal                Width             Meaning
====================  ================  ==========================================
``clear_done``        1                 the map clear after reset has ended
``elim_outcome``      2                 with ``elim_done``
``cols_used``         ``C_W``           ``C_u``
``rows_used``         ``R_W``           R
``rank``              ``C_W``
``col_bits``          ``R_MAX``         position 0 of every row
``col_pivot``         1                 the column at position 0 has a pivot
``aug_bits``          ``R_MAX``         augmented column
``row_pivot``         ``R_MAX``         row has a pivot
``row_rel``           ``R_MAX*REL_W``   reliability of the row's pivot column
``cs_rotate``         1, in             rotate, from cs
``final_rotate``      1, in             rotate, from out
====================  ================  ==========================================

Candidates (``chv_osd_cs``)
---------------------------

States: ``CS_IDLE``, ``CS_CAPTURE``, ``CS_GENERATE``, ``CS_DRAIN``,
``CS_SOLVE``.

``CS_CAPTURE`` pulses ``cs_rotate`` for ``C_MAX`` cycles with a column index
counting from ``C_u`` modulo ``C_MAX``. A column below ``C_u`` without a pivot
is captured while fewer than lambda are held: ``col_bits & row_pivot`` into
the next of ``LAMBDA_MAX`` capture registers of ``R_MAX`` bits, and its
index, with ``list_b_rel`` registered a cycle later. The count held is L.

``CS_GENERATE`` issues one candidate a cycle, in candidate order, with two
capture selects and their enables. The first tree stage forms ``y = aug ^
cap_a ^ cap_b`` masked by ``row_pivot`` and the products ``y_i ? rel_i : 0``.
The adder tree sums ``R_MAX`` values of ``REL_W`` bits with a register after
every level (eight levels in the large build, seven in the small) and adds the
reliabilities of the flipped columns in its last stage. The best stage keeps
the first candidate of lowest cost. ``CS_DRAIN`` waits for the tree to empty
and ``CS_SOLVE`` forms ``best_rows`` from the best candidate's selects, then
pulses ``cs_done``.

====================  ================  ==========================================
Signal                Width             Meaning
====================  ================  ==========================================
``best_candidate``    ``CAND_W``        valid from ``cs_done``
``best_cost``         ``COST_W``
``cand_count``        ``CAND_W``        ``1 + L + L(L-1)/2``
``order_used``        ``LAMBDA_W``      L
``best_rows``         ``R_MAX``         pivot rows whose column has x = 1
``best_flip_valid``   2                 free columns flipped by the best
``best_flip_index``   ``2*COL_W``       their list positions
====================  ================  ==========================================

Final check and result (``chv_osd_out``)
----------------------------------------

States of the result machine: ``OUT_IDLE``, ``OUT_XPASS``, ``OUT_ZERO``,
``OUT_HEAD0``, ``OUT_CORR``, ``OUT_SEND``. A second machine, ``CLR_IDLE``
and ``CLR_RUN``, clears the correction bitmap from ``job_take``, one word a
cycle for ``ceil(N/64)`` words. The bitmap is one ``chv_ram_1p`` of
``N_MAX/64`` words of 64 bits, written under a bit mask.

``OUT_XPASS`` pulses ``final_rotate`` for ``C_MAX`` cycles with the same
column index as the capture. A column below ``C_u`` has x = 1 when it has a
pivot and ``col_bits & best_rows`` is not zero (a pivot column has one 1,
in its pivot row), or when it is a flipped free column. Such columns enter a
16-entry FIFO, and the rotation pauses while the FIFO is full. The walk takes
each column from the FIFO, reads ``list_c_var``, sets the variable's bitmap
bit, reads the column's pointers and check words, and toggles its checks in
``r`` through ``res_toggle_valid``. The walk is the second instance of
``chv_osd_walk``. The pass ends when the ``C_MAX`` pulses are done, the x
test and the column FIFO are empty and the walk is idle, and
``residual_zero`` is sampled in the one cycle of ``OUT_ZERO`` that follows.

The header registers take the tag and error from the head job, C and the
eligible count from select, ``C_u``, R and the rank from elim at
``elim_done``, and the candidate fields from cs at ``cs_done``, and zero the
fields that the status does not set. ``header_load`` is ``core_abort``,
``reject_start`` or the one cycle of ``OUT_HEAD0``, which follows
``elim_done`` with a failure or the sample of ``residual_zero``. At the load
beat 0 enters the m_axis register and beat 1 the two-entry buffer.
``OUT_SEND`` waits for the last beat.
``OUT_CORR`` reads the hard RAM and the bitmap at the same word, one a cycle
ahead of the m_axis register through the two-entry buffer, with the first
read in the ``header_load`` cycle, and sends ``h ^ x``
for success and h otherwise. ``result_done`` is ``m_axis_tvalid &
m_axis_tready & m_axis_tlast``, and ``result_busy`` is high from the cycle
after ``header_load`` through ``result_done``. ``result_status``
(``STATUS_W``) goes with ``result_done`` to the counters.

Registers (``chv_osd_regs``)
----------------------------

The s_axil front end is ``chv_axil_slave`` with ``GRANT_STAGE`` set, the
one shared with the decoder's ``chv_regs_q``. A waiting read, or else a
write whose address and data have both arrived, is granted in a cycle
without a response held and performed in the next, which is one cycle later
than in the decoder. A write's pulses (``commit_req``, ``abort_req``,
``count_clear``) are high in the cycle it is performed, and ``bvalid`` rises
in the next.

====================  ================  ==========================================
Signal                Width             Meaning
====================  ================  ==========================================
``table_n/_m/_e``     16 each           to table, copied at a commit
``commit_req``        1                 to table
``abort_req``         1                 to select
``set_threshold``     ``THRESH_W``      to intake, sampled at a first beat
``set_col_limit``     ``LIMIT_W``
``set_lambda``        ``LAMBDA_W``
``abort_taken``       1, in             from select, same cycle as
                                        ``abort_req``
``core_busy``         1, in             from select
``result_busy``       1, in             from out
``buffers_used``      2, in             from intake
``clear_done``        1, in             from elim
====================  ================  ==========================================

The counters count ``first_beat``, ``result_done``, ``drained`` and
``result_done`` with a status other than success. The interrupt bits are set
by ``result_done``, ``commit_done`` and ``commit_refused``.

Memories
--------

=====================  ==============================  =====  ===========
Memory                 Organization (large build)      Ports  Unit
=====================  ==============================  =====  ===========
pointers               2 x 512 x 64, and one register  1P     table
check indices          4,096 x 64                      1P     table
soft values            2 x 512 x 64                    1P     intake
hard decisions         2 x 64 x 64                     1P     intake
check-to-row map       256 x 64                        1P     elim
correction bitmap      64 x 64                         1P     out
syndromes              2 x 2,048, flops                --     intake
histograms             2 x 128 x 13, flops             --     intake
residual               2,048, flops                    --     select
list and offsets       128 x 19 and 128 x 8, flops     --     select
array                  256 x 128 and 256, flops        --     elim
row data               256 x (11 + 1 + 7), flops       --     elim
covered flags          2,048, flops                    --     elim
captures               16 x 256 and 16 x 14, flops     --     cs
=====================  ==============================  =====  ===========

All RAMs sit behind ``chv_ram_1p``, which has a read latency of one cycle and
holds its read data while not read.

Phase budgets
-------------

Each term of the specification's cycle bound is met by its phase alone, so
the sum holds whatever the data. The fixed part of each term covers the
latencies below.

=============  ================================================================
Term           Fixed cycles used
=============  ================================================================
start          take, load of ``r``, first scan read
residual       scan and pointer latency, word latency, toggle stage, FIFOs
               empty
selection      16 prefix cycles, S1 to S4, ``build_start``
build          array clear, B0 to B2 drain, the covered test (2), and up to
               ``COL_WEIGHT_MAX - 1`` rollback cycles when a column overflows
elimination    two cycles a step, the consistency test (2), ``elim_done``
candidates     ``C_MAX`` capture cycles, one per candidate, the tree (at most
               8), the best stage, ``CS_SOLVE``, ``cs_done``
final check    ``C_MAX`` rotation cycles, the x test (2), the FIFO, pointer
               and word latency per column, toggles (1) and ``residual_zero``
               (2)
result         ``header_load``, two header beats, one beat a word, and the
               first bitmap and hard-decision read
=============  ================================================================

Timing
------

The long paths at 64 MHz are split as follows, each stage within about 40 to
60 cells:

* pivot search, 16-row groups in ``ELIM_SEARCH`` and the group choice, the
  AND-OR row select and the update in ``ELIM_APPLY``,
* the residual bit read ``r_c`` (a 2,048-way select) registered in B0,
  ahead of its use in B1,
* the histogram prefix, eight bins a cycle,
* the cost tree, a register after every adder level,
* the OR reductions of ``residual``, the covered test, the consistency test
  and the x test of ``OUT_XPASS``, two registered levels each.

Assertions
----------

The bound checkers assert one-hot phase ownership (at most one of select,
elim and out requests the column-read port, at most one of ``cs_rotate`` and
``final_rotate``), that ``job_take`` happens only with ``job_ready`` and the
core idle, that ``header_load`` happens once per job, that every take is
followed by exactly one ``result_done``, that the rows used never exceed
``R_MAX`` and the columns used never exceed C, and the AXI handshake rules on
every port.
