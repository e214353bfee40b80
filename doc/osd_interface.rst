Ordered-statistics post-processor interface specification
=========================================================

The ordered-statistics post-processor (``chv_osd``) is a companion block of
Chivilcoy-BP that is used on its own. It takes one job per s_axis packet, the
syndrome s of a window and one 8-bit soft value per variable, and returns one
result packet per job, in arrival order. The sign of a soft value gives the
hard decision h and its magnitude the reliability. The block keeps h on every
reliable variable and solves for the least reliable ones by Gauss-Jordan
elimination over GF(2) on their columns of the check matrix H, which the host
loads at run time. OSD-0 takes the elimination's solution, and OSD-CS of order
lambda also tries flipping one or two of the first lambda free columns and
keeps the candidate of lowest cost. The result carries a correction e with
H e = s exactly, or a failure status.

The decoder's result packet carries hard decisions only. A host that runs
this block after Chivilcoy-BP must therefore supply soft values of its own,
for example the posteriors of a software min-sum. With equal magnitudes the
selection falls back to variable index order.

This document specifies the ports, registers, table and packet formats and
the arithmetic, so that a transaction-level model built from it alone
predicts every result field and the cycle bound of every job. The units and
their interfaces are in the post-processor microarchitecture document.

Build parameters
----------------

Both builds come from the same RTL. The define ``CHV_OSD_SMALL`` selects the
small build.

=================================  =====  =====
Parameter                          Large  Small
=================================  =====  =====
``N_MAX`` variables                4096   1024
``M_MAX`` checks                   2048   512
``E_MAX`` edges                    16384  4096
``COL_WEIGHT_MAX`` column weight   16     16
``C_MAX`` columns eliminated       128    64
``R_MAX`` rows eliminated          256    128
``LAMBDA_MAX`` OSD-CS order        16     16
Job buffers                        2      2
=================================  =====  =====

Clock and reset
---------------

The block has one clock, ``clk``, specified at 64 MHz, and one synchronous
active-low reset, ``rst_n``. There is a single clock domain, so a reset always
resets the whole block. Cycles after a reset are numbered from cycle 0, the
first cycle in which ``rst_n`` is high.

From the first rising edge of ``clk`` at which ``rst_n`` is low through cycle
0, every ready and valid output (``s_axil_awready``, ``s_axil_wready``,
``s_axil_arready``, ``s_axil_bvalid``, ``s_axil_rvalid``, the same on
``s_axi``, ``s_axis_tready``, ``m_axis_tvalid``) and ``irq`` are low. A
transfer in the cycle in which ``rst_n`` falls is abandoned with the rest of
the state. From cycle 1 every port may accept a transfer.

Reset ends every job without a result and drops both job buffers with any
packet partly received. A packet partly sent on ``m_axis`` is cut and its
remaining beats are never sent. Beats that a source keeps presenting on
``s_axis`` after a reset are taken as the first beats of a new packet. Reset
sets every register to its reset value, clears the counters and sets the
table state to not committed. The pointer and check-index memories keep their
contents, so the host may commit again without reloading them. Note that the
beats of a write burst that were taken before the reset stay written, so a
host whose table write was cut by a reset must write the table again before
it commits.

The check-to-row map is cleared after every reset, one 64-bit word per cycle,
in cycles 0 to ``M_MAX/8 - 1`` (256 cycles in the large build, 64 in the
small). Packets are received and registers and the table are written
meanwhile, but no job is taken into the core before cycle ``M_MAX/8``.
``STATUS`` shows the clear as running.

Ports
-----

All buses follow the AMBA AXI4, AXI4-Lite and AXI4-Stream rules. A transfer
happens in a cycle in which valid and ready are both high, and a source never
drops valid or changes the payload before the transfer. No ready or valid
output depends combinationally on an input of its own port.

=====================  ====  =====  =======================================
Port                   Dir   Width  Function
=====================  ====  =====  =======================================
``clk``                in    1      clock
``rst_n``              in    1      synchronous reset, active low
``s_axil_awaddr``      in    12     register write address
``s_axil_awvalid``     in    1
``s_axil_awready``     out   1
``s_axil_wdata``       in    32
``s_axil_wstrb``       in    4      ignored, every write is a full word
``s_axil_wvalid``      in    1
``s_axil_wready``      out   1
``s_axil_bresp``       out   2
``s_axil_bvalid``      out   1
``s_axil_bready``      in    1
``s_axil_araddr``      in    12
``s_axil_arvalid``     in    1
``s_axil_arready``     out   1
``s_axil_rdata``       out   32
``s_axil_rresp``       out   2
``s_axil_rvalid``      out   1
``s_axil_rready``      in    1
``s_axi_awid``         in    4
``s_axi_awaddr``       in    20     byte address
``s_axi_awlen``        in    8
``s_axi_awsize``       in    3
``s_axi_awburst``      in    2
``s_axi_awvalid``      in    1
``s_axi_awready``      out   1
``s_axi_wdata``        in    64
``s_axi_wstrb``        in    8
``s_axi_wlast``        in    1
``s_axi_wvalid``       in    1
``s_axi_wready``       out   1
``s_axi_bid``          out   4
``s_axi_bresp``        out   2
``s_axi_bvalid``       out   1
``s_axi_bready``       in    1
``s_axi_arid``         in    4
``s_axi_araddr``       in    20
``s_axi_arlen``        in    8
``s_axi_arsize``       in    3
``s_axi_arburst``      in    2
``s_axi_arvalid``      in    1
``s_axi_arready``      out   1
``s_axi_rid``          out   4
``s_axi_rdata``        out   64
``s_axi_rresp``        out   2
``s_axi_rlast``        out   1
``s_axi_rvalid``       out   1
``s_axi_rready``       in    1
``s_axis_tdata``       in    64     syndrome and soft values
``s_axis_tuser``       in    8      job tag
``s_axis_tlast``       in    1
``s_axis_tvalid``      in    1
``s_axis_tready``      out   1
``m_axis_tdata``       out   64     result header and correction
``m_axis_tuser``       out   8      job tag, on every beat
``m_axis_tlast``       out   1
``m_axis_tvalid``      out   1
``m_axis_tready``      in    1
``irq``                out   1      level interrupt
=====================  ====  =====  =======================================

Registers (s_axil)
------------------

The register port accepts a read address and a write address and data
independently, one of each at a time, and performs one transaction at a
time. When a read and a write are both waiting, the read is performed first.
A write is performed when both its address and data have been accepted, and
``s_axil_bvalid`` rises in the cycle after the one in which it is performed.
That cycle is the write's perform cycle wherever this document compares a
write with other events. Bits ``[1:0]`` of an address are ignored. A read or
write of an offset that is not in the map gets ``SLVERR`` (read data zero). A
write to a read-only register is ignored and gets ``OKAY``. A write-only
register reads as zero. Bits not named in a register read as zero and are
ignored on write.

======  =================  ====  ==============================================
Offset  Name               Type  Fields
======  =================  ====  ==============================================
0x000   ``ID``             RO    ``0x4348564F``
0x004   ``VERSION``        RO    ``0x00010000``, [31:16] major,
                                 [15:0] minor
0x008   ``BUILD0``         RO    [15:0] ``N_MAX``, [31:16] ``M_MAX``
0x00C   ``BUILD1``         RO    [15:0] ``E_MAX``, [23:16] ``COL_WEIGHT_MAX``,
                                 [31:24] ``LAMBDA_MAX``
0x010   ``BUILD2``         RO    [15:0] ``C_MAX``, [31:16] ``R_MAX``
0x014   ``TABLE_N``        RW    [15:0] variable count N of the next commit
0x018   ``TABLE_M``        RW    [15:0] check count M of the next commit
0x01C   ``TABLE_E``        RW    [15:0] edge count E of the next commit
0x020   ``CONTROL``        WO    [0] commit, [1] abort
0x024   ``TABLE_STATUS``   RO    [1:0] state, [8] last commit request
                                 refused, [23:16] error code
0x028   ``TABLE_ERR_LOC``  RO    [15:0] column of the first fault
0x02C   ``SETTINGS``       RW    [6:0] threshold, [15:8] column limit,
                                 [20:16] lambda
0x030   ``STATUS``         RO    [1:0] job buffers in use, [2] core busy,
                                 [3] result being sent, [4] map clear
                                 running, [8] last abort took effect
0x034   ``IRQ_STATUS``     W1C   [0] done, [1] commit, [2] error, [3] refused
0x038   ``IRQ_ENABLE``     RW    [3:0], same bits as ``IRQ_STATUS``
0x040   ``CNT_JOBS_IN``    RO    packets whose first beat was taken
0x044   ``CNT_JOBS_OUT``   RO    result packets completed
0x048   ``CNT_DRAINED``    RO    packets drained, see `Rejected jobs`_
0x04C   ``CNT_FAILED``     RO    result packets with a status other than
                                 success
0x05C   ``CNT_CLEAR``      WO    any write clears 0x040 to 0x04C
======  =================  ====  ==============================================

Every RW register resets to zero except ``SETTINGS``, which resets to
threshold 127, column limit ``C_MAX`` and lambda 0 (``0x0000807F`` in the
large build, ``0x0000407F`` in the small). Counters are 32 bits and wrap.
``STATUS`` bit 8 resets to zero.

A write to ``CONTROL`` with bit 0 set is a commit request (see `Commit`_) and
one with bit 1 set is an abort request (see `Abort`_). A write with both bits
set makes both requests in its perform cycle, and each is judged as if it
were alone.

``TABLE_STATUS`` state values are 0 not committed, 1 check pass running,
2 committed and 3 failed. In the failed state the error code and
``TABLE_ERR_LOC`` give the fault. In the other states both read zero, except
that the not-committed state reports error code ``0x01``.

In ``STATUS``, a job buffer is in use from the first beat of its packet
through the last beat of its result. The core is busy from the take of a job
(see `Order and take`_) through the last beat of its result. A result is
being sent from the first cycle its header is presented through its last
beat. Bit 8 is set in the cycle after an abort request that took effect and
cleared in the cycle after one that did not.

The interrupt output is the registered OR of ``IRQ_STATUS & IRQ_ENABLE``.
``done`` is set when the last beat of any result packet is sent, ``error``
when that packet's status is not success, ``commit`` when a commit request
that was not refused ends (committed or failed), and ``refused`` when a
commit request is refused.

Column table
------------

The host writes H by columns through ``s_axi``: a pointer per variable and
the check indices of every column. Column j holds the checks of edges
``p_j`` to ``p_{j+1} - 1``, where ``p_j`` is pointer j. Its weight is
``w_j = p_{j+1} - p_j``. The table is then committed with the register
``CONTROL``, and a committed table is used by every job until it is written
again.

Memory map
~~~~~~~~~~

=========================================  =====================================
Bytes                                      Contents
=========================================  =====================================
``0x00000`` to ``2*N_MAX + 7``             pointers, pointer j in bytes ``2j``
                                           and ``2j+1``
``0x10000`` to ``0x10000 + 2*E_MAX - 1``   check indices, edge k in bytes
                                           ``0x10000 + 2k`` and ``+ 2k + 1``
=========================================  =====================================

Every field is a 16-bit little-endian value, four to a 64-bit beat, so beat
a of a region holds entries ``4a`` to ``4a + 3`` with entry ``4a + i`` in
bits ``[16i+15:16i]``. All 16 bits of every pointer and check index are
stored and checked. Pointers 0 to N of the committed N are used, and the last
beat of the pointer region holds pointer ``N_MAX`` in its first field and
three fields that are stored but never used.

Write and read rules
~~~~~~~~~~~~~~~~~~~~

The port takes one write burst at a time: ``s_axi_awready`` stays low from an
accepted address until the write response has been accepted. Bursts must be
INCR with ``AWSIZE`` 3 (8 bytes). A burst ends at ``WLAST``, and ``AWLEN`` is
not checked against it. The address is aligned down to 8 bytes and increments
by 8 per beat. It does not wrap at the top of the 20-bit range, so a beat past
``0xFFFF8`` lies in neither region. Byte strobes apply per byte.

Each beat is judged alone. A beat is written only if its address lies in one
of the two regions and the table is free. The table is not free while a job
is in the block (see `Order and take`_) or while the table state is check
pass running. A written beat, also one with no strobe set, sets the table
state to not committed. The write response is ``OKAY`` when every beat of the
burst was written and ``SLVERR`` otherwise. A burst that is not INCR or whose
size is not 8 bytes writes nothing and gets ``SLVERR``, and all its beats are
still accepted until ``WLAST``.

Reads are not supported. Every read burst is answered with ``ARLEN+1`` beats
of zero data with ``SLVERR``, in order, one burst at a time.

Commit
~~~~~~

A commit request is refused while a job is in the block or while the check
pass runs. A refused request changes nothing else. It sets bit 8 of
``TABLE_STATUS`` and the ``refused`` interrupt bit, and the next request that
is not refused clears bit 8.

A request that is not refused copies ``TABLE_N``, ``TABLE_M`` and ``TABLE_E``
as the committed N, M and E and sets the state to check pass running. The
dimensions are checked first, in this order, and the first fault ends the
commit as failed:

* N must be 1 to ``N_MAX`` (``N_RANGE``),
* M must be 1 to ``M_MAX`` (``M_RANGE``),
* E must be at most ``E_MAX`` (``E_RANGE``).

The check pass then reads the table column by column, for j = 0 to N-1, and
within column j checks in this order:

1. ``p_{j+1} < p_j`` is a fault (``POINTER_ORDER``),
2. ``p_{j+1} > E`` is a fault (``POINTER_END``),
3. ``w_j > COL_WEIGHT_MAX`` is a fault (``WEIGHT``),
4. the check indices of edges ``p_j`` to ``p_{j+1} - 1`` in edge order, where
   an index at or above M is a fault (``CHECK_RANGE``) and otherwise an index
   equal to one of an earlier edge of the same column is a fault
   (``CHECK_REPEAT``).

After the last column, ``p_N`` must equal E (``POINTER_END``). The first fault
ends the commit as failed, with the column j in ``TABLE_ERR_LOC``, or N for
the final pointer test, or zero for a dimension fault. A commit with no fault
ends as committed. A column of weight 0 is legal. Pointer ``p_0`` may be
above zero, and edges below it are never read.

For a request performed in cycle P, the state reads check pass running from
cycle P + 1. After a dimension fault it reads failed from cycle P + 2.
Otherwise it reads check pass running at least through cycle P + 10 and leaves
that state within ``3*N + ceil(E/4) + 16`` cycles of cycle P.

Jobs
----

Packet format
~~~~~~~~~~~~~

A job packet is ``ceil(M/64)`` syndrome beats followed by ``ceil(N/8)`` soft
beats, with ``TLAST`` on its last beat, where N and M are the committed
values. The tag is ``s_axis_tuser`` of the first beat, and ``s_axis_tuser``
of later beats is ignored.

* Syndrome beat b bit i is the syndrome bit of check ``64b + i``.
* Soft beat b bits ``[8i+7:8i]`` are the soft value of variable ``8b + i``, an
  8-bit two's complement number.

Pad content is ignored. Syndrome bits of checks at or above M are taken as 0.
Soft values of variables at or above N take no part in the job, and their
hard decision is 0.

At its first beat the packet samples the threshold, column limit and lambda
from ``SETTINGS``, and the table state. A register write performed in the
cycle of the first beat is not seen by that job.

Rejected jobs
~~~~~~~~~~~~~

A job is rejected, and its result is a header with status rejected and the
error code below, in the first of these cases that applies:

1. The table state sampled at the first beat is not committed (``0x01``), or
   failed (the failed commit's error code). Check pass running counts as not
   committed.
2. The column limit is 0 or above ``C_MAX``, or lambda is above
   ``LAMBDA_MAX`` (``SETTINGS``, ``0x02``).
3. ``TLAST`` comes on a beat before beat ``ceil(M/64) + ceil(N/8) - 1``
   (``SHORT``, ``0x03``).
4. That beat has no ``TLAST`` (``LONG``, ``0x04``).

In cases 1 and 2 the whole packet is drained to ``TLAST``, and in case 4 the
rest of it is. The packet of a rejected job is counted in ``CNT_DRAINED``
when its ``TLAST`` is taken.

Order and take
~~~~~~~~~~~~~~

Results leave in the order in which the packets' first beats arrived. The
block holds two jobs. A job is in the block from the cycle its first beat is
taken through the cycle its result's last beat is sent, and it holds one of
the two job buffers for that time. ``s_axis_tready`` stays high within a
packet and is low at a packet boundary only while both buffers are in use
(and during reset and in cycle 0).

The core works on one job at a time. It takes a job in cycle::

   T = max(t_in + 1, t_out + 1, M_MAX/8)

where ``t_in`` is the cycle in which the job's ``TLAST`` is taken and
``t_out`` the cycle in which the previous job's last result beat is sent
(left out for the first job after a reset). A rejected job is taken like any
other and its header follows at once.

Decoding
--------

Number formats
~~~~~~~~~~~~~~

For every variable j below N with soft value ``v_j``, the hard decision is
``h_j = 1`` when ``v_j < 0`` and 0 otherwise, and the reliability ``rel_j`` is
``|v_j|``, with -128 read as -127, so ``rel_j`` is 0 to 127. The matrix H is
the committed table with N columns and M rows. Every sum below is over GF(2)
unless it is a cost.

Residual
~~~~~~~~

The residual is ``r = s + H h``, the syndrome bits that h leaves unsatisfied.

Selection
~~~~~~~~~

The eligible variables are those below N with ``rel_j`` at most the
threshold. They are ordered by ascending reliability, and variables of equal
reliability by ascending index. The list is the first C of this order, with
``C = min(eligible count, column limit)``. List position k is column k of
the elimination.

Rows and build
~~~~~~~~~~~~~~

The columns used are the longest prefix of the list whose columns touch at
most ``R_MAX`` distinct checks together. ``C_u`` is its length. The rows are
those distinct checks, and R is their number. Row numbers are given in order
of first appearance, taking the used columns in list order and the checks of
each column in edge order.

The job fails as uncovered when some check c below M has ``r_c = 1`` and no
used column touches it. Elimination does not run.

Elimination
~~~~~~~~~~~

The array A has R rows and ``C_u`` columns, with ``A[i][k] = 1`` when column
k touches the check of row i, and an augmented column with bit ``r_c`` of the
check c of row i. For k = 0 to ``C_u - 1``, the lowest-numbered row without a
pivot that has a 1 in column k becomes the pivot of column k and is added to
every other row that has a 1 in column k, the augmented bit included. When no
such row exists, column k has no pivot. The rank is the number of pivots.

The job fails as unsolvable when a row without a pivot has augmented bit 1.
Otherwise the system is consistent. Note that the pivot columns, the rank and
every candidate below are the same for any row numbering.

Candidates
~~~~~~~~~~

Let ``q_1, q_2, ...`` be the used columns without a pivot, in list order,
``L = min(lambda, their number)`` and ``a_i`` the augmented bit of row i after
elimination. A candidate is a set F of columns among ``q_1`` to ``q_L``. Its
solution x over the used columns sets ``x_q = 1`` for q in F, ``x_q = 0`` for
the other columns without a pivot, and for the pivot column k of row i::

   x_k = a_i + (sum over q in F of A[i][q])

where A is the array after elimination. With x placed at the variables of
the used columns and zero elsewhere, every candidate satisfies ``H x = r``.
The candidates are numbered in this order:

* candidate 0, the empty set (OSD-0),
* candidates 1 to L, the single columns ``{q_1}`` to ``{q_L}``,
* then every pair ``{q_i, q_j}`` with i < j, in lexicographic order
  (``{q_1, q_2}``, ``{q_1, q_3}``, ... ``{q_1, q_L}``, ``{q_2, q_3}``, ...).

There are ``1 + L + L(L-1)/2`` candidates, at most 137. With lambda 0, or
when every used column has a pivot, only OSD-0 is evaluated.

The cost of a candidate is the sum of ``rel`` of the variables of the used
columns with ``x_k = 1``, which are the variables whose decision differs from
h. It is at most ``C_MAX * 127 = 16256`` and is reported in 16 bits. The
chosen candidate has the lowest cost, and among equal costs the lowest
number.

Correction and final check
~~~~~~~~~~~~~~~~~~~~~~~~~~

The correction is ``e = h + x``, where x is the chosen candidate's solution
placed at the variables of the used columns and zero elsewhere. The block
then adds the columns of the variables with ``x_k = 1`` to r and reports
success only when every check is then satisfied. This tests the elimination
and the candidates against the table. A job that fails it ends with status
internal error, which is never expected and indicates a hardware fault.

A job whose residual is zero ends with success and ``e = h`` whatever its
list, because OSD-0 then has cost 0 and comes first.

Results (m_axis)
----------------

Each job produces one packet: a two-beat header, followed by the correction
when the header's correction bit is set. ``m_axis_tuser`` carries the job's
tag on every beat and ``TLAST`` marks the last beat.

======  ==========  ============================================================
Beat    Bits        Field
======  ==========  ============================================================
0       [7:0]       tag
0       [11:8]      status
0       [12]        correction follows
0       [23:16]     error code
0       [31:24]     chosen candidate
0       [47:32]     cost
0       [55:48]     columns used ``C_u``
0       [63:56]     rank
1       [15:0]      rows used R
1       [23:16]     list length C
1       [31:24]     candidates evaluated, ``1 + L + L(L-1)/2``
1       [47:32]     eligible count
1       [55:48]     L
1       [63:56]     zero
======  ==========  ============================================================

Bits not named are zero. The correction is ``ceil(N/64)`` beats, beat b bit i
holding bit ``64b + i`` of the correction, and bits at or above N are zero.

======  ===============  ==========  ===============================================
Code    Status           Correction  Fields set
======  ===============  ==========  ===============================================
0       success          e           all
1       uncovered        h           ``C_u``, R, C, eligible count
2       unsolvable       h           ``C_u``, R, C, eligible count, rank
3       internal error   h           all
4       aborted          none        tag and status only
5       rejected         none        tag, status and error code
======  ===============  ==========  ===============================================

Fields that a status does not set are zero. The correction bit is set for
codes 0 to 3. The error code is nonzero only for rejected jobs.

==========  ===================  ==============================================
Code        Name                 Meaning
==========  ===================  ==============================================
0x00        ``NONE``
0x01        ``NOT_COMMITTED``    job rejected, table not committed
0x02        ``SETTINGS``         job rejected, settings beyond the build
0x03        ``SHORT``            job rejected, packet too short
0x04        ``LONG``             job rejected, packet too long
0x10        ``N_RANGE``          commit, N is 0 or above ``N_MAX``
0x11        ``M_RANGE``          commit, M is 0 or above ``M_MAX``
0x12        ``E_RANGE``          commit, E is above ``E_MAX``
0x13        ``POINTER_ORDER``    commit, a pointer below the one before it
0x14        ``POINTER_END``      commit, a pointer above E or ``p_N`` not E
0x15        ``WEIGHT``           commit, a column heavier than
                                 ``COL_WEIGHT_MAX``
0x16        ``CHECK_RANGE``      commit, a check index at or above M
0x17        ``CHECK_REPEAT``     commit, a check repeated in its column
==========  ===================  ==============================================

A rejected job whose table state was failed carries the commit's code 0x10 to
0x17. When several outcomes could apply, the first of these decides: rejected
(in the priority of `Rejected jobs`_), aborted, uncovered, unsolvable,
internal error, success.

Abort
-----

An abort request performed in cycle P takes effect when the core holds a
job that is not rejected, that was taken in cycle P or earlier (``T <= P``),
and whose first header beat has not yet been presented on ``m_axis`` (with
``m_axis_tvalid`` high). The job then ends with status aborted and a
header only, presented in cycle ``P + 16`` or earlier. Otherwise the request
has no effect and is not kept for a later job. That is the case while the
core is idle, while it holds a rejected job, and from the first cycle its
header is presented. A job in a job buffer that the core has not taken is
never affected. ``STATUS`` bit 8 tells whether the last abort request took
effect.

The cycle in which a job's header is first presented is bounded by the cycle
bound but not fixed by this document. A model therefore takes it from the
port, and an abort request in an earlier cycle than that takes effect.

Cycle bound
-----------

Every job's result ends within a bound B of cycles, counted from its take
cycle T to the cycle its last result beat is sent, less every cycle in which
``m_axis_tvalid`` is high and ``m_axis_tready`` low. B is computed from the
committed table, the job and the results of the rules above.

For a column j, ``w_j`` is its weight and ``W_j`` the number of 64-bit check
words that hold its edges, 0 when ``w_j = 0`` and otherwise
``floor((p_j + w_j - 1)/4) - floor(p_j/4) + 1``. The columns visited by the
build are the used columns and, when ``C_u < C``, list column ``C_u`` (the
overflow column). F is the set of columns with ``x_k = 1`` in the chosen
candidate, and ``K = 1 + L + L(L-1)/2``.

========================  =====================================================
Term                      Cycles
========================  =====================================================
start                     4
residual                  ``ceil(N/64) + 8`` plus ``W_j + 1`` for every variable
                          j below N with ``h_j = 1``
selection                 ``ceil(N/8) + 32``
build                     ``12`` plus ``2*w_j + W_j + 2`` for every visited
                          column, plus ``COL_WEIGHT_MAX`` when there is an
                          overflow column
elimination               ``2*C_u + 6``
candidates                ``C_MAX + K + 16``
final check               ``C_MAX + 16`` plus ``W_j + 2`` for every column in F
result                    ``ceil(N/64) + 6``
========================  =====================================================

B is the sum of the terms that the job's outcome reaches:

==================================  =============================================
Status                              B
==================================  =============================================
rejected                            8
uncovered                           start, residual, selection, build, result
unsolvable                          as uncovered, plus elimination
success, internal error             every term
aborted                             ``P + 17 - T``, for an abort request
                                    performed in cycle P
==================================  =============================================

At the large build's limits, with 128 used columns of weight 16 at offsets
1 mod 4, lambda 16 and every used column in F, the terms other than the
residual add up to 7,205 cycles.

Requests that meet
------------------

==================================================  ============================
Requests                                            Outcome
==================================================  ============================
commit request while a job is in the block or the   refused
check pass runs
commit request in the cycle of a packet's first     refused, the job is in the
beat, or of a result's last beat                    block in that cycle
table write beat while a job is in the block or     beat not written,
the check pass runs                                 ``SLVERR``
table write beat in the perform cycle of a commit   the beat is written first,
request that is not refused                         the state becomes check pass
                                                    running and the pass reads
                                                    the beat
first beat of a packet in a cycle in which the      rejected, ``NOT_COMMITTED``
table state is check pass running
``SETTINGS`` write in the cycle of a packet's       the job keeps the earlier
first beat                                          settings
abort request in a job's take cycle                 takes effect
abort request in the cycle before the job's header  takes effect
is presented
abort request in the cycle the header is presented  no effect
or later
abort request while the core is idle or holds a     no effect, not kept
rejected job
abort request and a job still in a job buffer       the buffered job is not
                                                    affected
commit and abort in one ``CONTROL`` write           both judged alone
an interrupt event and a write-one-to-clear of the  the bit stays set
same bit in one cycle
counter clear and a count in one cycle              the counter reads zero after
                                                    the clear
register read and write both waiting                the read first
reset with any request, transfer or job             reset wins, a transfer in
                                                    the cycle in which ``rst_n``
                                                    falls is abandoned, and
                                                    every job ends without a
                                                    result
==================================================  ============================
