Chivilcoy-BP interface specification
====================================

Chivilcoy-BP decodes one syndrome window per job with row-layered normalized
min-sum belief propagation over a check matrix that the host loads at run
time. When plain BP fails, the block runs a bounded depth-first search of
forced-flip trials that restart from saved snapshots. Every job that is
submitted produces exactly one result packet, in submission order, whatever
the input.

This document is the reference for the ports, the registers, the memory and
packet formats and the decoding arithmetic. It is written so that a
transaction-level model built from it alone predicts every result field of
every job bit for bit. The internal pipeline and the unit interfaces are in
the microarchitecture document.

Build parameters
----------------

Both builds come from the same RTL. The small build is selected by the
define ``CHV_SMALL``.

==========================  =========  =========
Parameter                   Large      Small
==========================  =========  =========
``N_MAX`` variables          4096       1024
``M_MAX`` checks             2048       512
``E_MAX`` edges              16384      4096
``LANES`` slots per row      64         16
``SNAPSHOTS`` saved states   4          2
``W_MAX`` table rows         320        512
``CPW`` checks per row       16         4
``K_MAX`` candidates         16         16
``HIST`` history sweeps      8          8
Job queue depth              4          4
Completion queue depth       8          8
==========================  =========  =========

Clock and reset
---------------

The block has one clock, ``clk``, specified at 64 MHz, and one synchronous
active-low reset, ``rst_n``. There is a single clock domain, so a reset always
resets the whole block.

From the first rising edge of ``clk`` at which ``rst_n`` is low until the end
of the first cycle after it rises, every ready and valid output
(``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``, ``s_axil_bvalid``,
``s_axil_rvalid``, the same on ``s_axi``, ``s_axis_tready``,
``m_axis_tvalid``) and ``irq`` are low. A transfer in the cycle in which
``rst_n`` falls is abandoned with the rest of the state. From the second cycle
after reset every port may accept a transfer.

Reset clears every register, both queues, the counters, the committed-code
state (the code reads as not committed) and any job in flight. A packet that
was partly sent on ``s_axis`` or ``m_axis`` when reset was asserted is
abandoned. The contents of the edge table and the prior buffers are kept in
their memories but are not trusted: the host must commit the code again
before submitting jobs. A syndrome beat that the source keeps presenting
after a reset is treated as the first beat of a new packet (see `Pairing
syndromes with jobs`_).

Ports
-----

All buses follow the AMBA AXI4, AXI4-Lite and AXI4-Stream rules: a transfer
happens in a cycle in which valid and ready are both high, and a source never
drops valid or changes the payload before the transfer.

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
``s_axis_tdata``       in    64     syndrome bits
``s_axis_tuser``       in    24     job tag and bit count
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

Register interface (s_axil)
---------------------------

The register port accepts a read address and a write address and data
independently, one of each at a time, and performs one transaction at a
time. When a read and a write are both waiting, the read is performed
first. A write is performed when both its address and data have been
accepted, and ``s_axil_bvalid`` rises in the cycle after the one in which it
is performed. That cycle is the write's perform cycle wherever this document
compares a write with other events. No ready or valid output of any port
depends combinationally on an input of that port. Bits ``[1:0]`` of an
address are ignored. A read or write of an offset that is not in the map gets
``SLVERR`` (read data zero). A write to a read-only register is ignored and
gets ``OKAY``. A write-only register reads as zero. Bits not named in a
register read as zero and are ignored on write.

======  ================  ====  ===============================================
Offset  Name              Type  Fields
======  ================  ====  ===============================================
0x000   ``ID``            RO    ``0x43485642``
0x004   ``BUILD0``        RO    [15:0] ``N_MAX``, [31:16] ``M_MAX``
0x008   ``BUILD1``        RO    [15:0] ``E_MAX``, [23:16] ``LANES``,
                                [27:24] ``SNAPSHOTS``
0x00C   ``BUILD2``        RO    [15:0] ``W_MAX``, [23:16] ``K_MAX``,
                                [27:24] ``HIST``, [31:28] job queue depth
0x010   ``CODE_N``        RW    [12:0] variable count N of the next commit
0x014   ``CODE_M``        RW    [11:0] check count M of the next commit
0x018   ``CODE_COMMIT``   WO    [9:0] row count W; the write requests a commit
0x01C   ``CODE_STATUS``   RO    [1:0] state, [8] last commit request refused,
                                [23:16] error code
0x020   ``CODE_ERR_LOC``  RO    [9:0] row, [23:16] slot or descriptor index
0x030   ``JOB_ITER``      RW    [7:0] maximum iterations, [15:8] trial
                                iterations
0x034   ``JOB_SEARCH``    RW    [2:0] depth, [12:8] K, [19:16] window
0x038   ``JOB_BUDGET``    RW    [15:0] trial budget
0x03C   ``JOB_MISC``      RW    [1:0] normalization, [8] prior buffer
0x040   ``JOB_SEED``      RW    [15:0] LFSR seed
0x044   ``JOB_SUBMIT``    WO    [7:0] tag; the write submits a job
0x048   ``ABORT``         WO    [7:0] tag; the write aborts a job
0x04C   ``SYND_TIMEOUT``  RW    [23:0] syndrome wait limit in units of 256
                                cycles, 0 disables it
0x050   ``STATUS``        RO    [2:0] jobs in the queue, [4] queue full,
                                [5] decoder busy, [6] result being sent,
                                [7] any job queued or running
0x054   ``IRQ_STATUS``    W1C   [0] done, [1] commit, [2] error, [3] refused,
                                [4] completion queue overflow
0x058   ``IRQ_ENABLE``    RW    [4:0], same bits as ``IRQ_STATUS``
0x05C   ``COMPL``         RO    pop on read: [31] valid, [23:16] error code,
                                [11:8] status, [7:0] tag
0x060   ``CNT_JOBS``      RO    result packets completed
0x064   ``CNT_FAILED``    RO    result packets with a status other than success
0x068   ``CNT_STRAY``     RO    syndrome packets drained with no waiting job
                                of their tag
0x06C   ``CNT_REFUSED``   RO    submits and commit requests refused
0x070   ``PERF_SWEEPS``   RO    sweeps completed
0x074   ``PERF_CYCLES``   RO    sweep cycles, see `Performance counters`_
0x078   ``PERF_SLOTS``    RO    active slots issued in sweeps
0x07C   ``CNT_CLEAR``     WO    any write clears 0x060 to 0x078
======  ================  ====  ===============================================

The reset value of every RW register is zero except ``JOB_ITER``, which
resets to ``0x0000_0014`` (20 iterations, no trial iterations), and
``JOB_SEARCH``, which resets to ``0x0008_0000`` (depth 0, K 0, window 8).
Counters are 32 bits and wrap.

``CODE_STATUS`` state values are 0 not committed, 1 check pass running,
2 committed and 3 failed. In the failed state the error code and
``CODE_ERR_LOC`` give the first fault that the check pass found. In the other
states both read zero, except that the not-committed state reports error code
``0x01``.

The interrupt output is the OR of ``IRQ_STATUS & IRQ_ENABLE``. ``done`` is
set at the end of any result packet, ``error`` at the end of one whose status
is not success, ``commit`` when a check pass ends, ``refused`` when a submit or
a commit request is refused, and the overflow bit when a completion record is
lost because the completion queue is full (the record is dropped, the result
packet is not affected). The end of a result packet takes effect in the cycle
after its last beat (see `Order of completion`_).

Loading the code
----------------

The host writes the edge table through ``s_axi``, writes ``CODE_N`` and
``CODE_M``, and writes the row count W to ``CODE_COMMIT``. The block then runs
a check pass over the table (see `Commit time`_) and sets ``CODE_STATUS`` to
committed or failed. The committed N, M and W are used until the committed
state is cleared.

A commit request is refused, with no other effect, while any job is queued or
running or while a check pass runs. A refused request sets the refused bit of
``CODE_STATUS`` (cleared by the next accepted request), the ``refused``
interrupt bit and ``CNT_REFUSED``. A job counts as queued or running from the
cycle its submit write is performed through the cycle after the last beat of
its result packet.

Any ``s_axi`` write beat that is accepted into the edge table clears the
committed state to not committed.

Edge table
~~~~~~~~~~

The table holds W rows that are processed in order on every sweep. A row has
``LANES`` slots, each holding a variable index, ``CPW`` check descriptors and
a layer-end flag. The checks of a row occupy contiguous slots from slot 0 in
descriptor order: descriptor 0 owns slots 0 to w0-1, descriptor 1 the next w1
slots, and so on. Valid descriptors are contiguous from descriptor 0. Slots
past the last check are idle and their contents are ignored. A row with no
valid descriptor is an idle row. A layer is a run of rows ending with a row
whose layer-end flag is set, or ending with row W-1.

Row r starts at byte address ``r * 4 * LANES``. Within a row:

=====================================  =========================================
Bytes                                  Contents
=====================================  =========================================
``2j`` to ``2j+1``, j < ``LANES``      slot j variable index, 16 bits
``2*LANES + 4d`` to ``+3``, d < CPW    descriptor d: [15:0] check index,
                                       [20:16] weight, [31] valid
``3*LANES``                            bit 0: layer end
``3*LANES+8`` to ``4*LANES-1``         reserved
=====================================  =========================================

All fields are little endian. Descriptor bits not named are ignored. The
table occupies bytes ``0x00000`` to ``W_MAX * 4 * LANES - 1``.

The block ties a variable to nothing but its index, which selects its bank
(index mod ``LANES``), its prior byte and its correction bit. The host can
therefore number the code's variables freely below N, and a host packer
chooses the numbering so that the slots of every row fall in distinct banks.
The host then writes the prior of each variable at its own index and reads
its correction from the bit at that index. Indices that no variable takes
appear in no slot. Note that the candidate ranking of the search breaks its
last ties by variable index, so a different numbering can change the order
of trials.

Check pass
~~~~~~~~~~

The check pass verifies the table against the committed dimensions and finds
the first fault in this order. First the dimensions: N, M and W must be at
least 1 and at most ``N_MAX``, ``M_MAX`` and ``W_MAX`` (``DIMS``). Then the
rows in table order, and within a row the checks below in the order of the
table, each reporting the lowest descriptor or slot index at which it fails.
Then the totals.

=====  ===================  ===================================================
Code   Name                 Fault
=====  ===================  ===================================================
0x10   ``DIMS``             N, M or W is zero or above its build limit
0x11   ``WEIGHT``           a valid descriptor has weight 0 or above 16
0x12   ``ROW_OVERFLOW``     a valid descriptor follows an invalid one, or
                            the weights of the row add up to more than
                            ``LANES``
0x13   ``CHECK_RANGE``      a valid descriptor's check index is at or above M
0x14   ``CHECK_REPEAT``     a check index already appeared in an earlier
                            descriptor of the table
0x15   ``VAR_RANGE``        an active slot's index is at or above N
0x16   ``BANK_CONFLICT``    an active slot has the same bank (index mod
                            ``LANES``) as a lower active slot of its row
0x17   ``LAYER_REPEAT``     an active slot's variable already appears in an
                            earlier row of the same layer
0x18   ``EDGES``            the weights of all rows add up to more than
                            ``E_MAX``
0x19   ``CHECK_MISSING``    fewer than M valid descriptors in the table
=====  ===================  ===================================================

``CODE_ERR_LOC`` gives the row and the descriptor index (codes 0x11 to 0x14)
or slot index (0x15 to 0x17) of the first fault, and zero for 0x10, 0x18 and
0x19. Because repeats and out-of-range checks are faults, a table that passes
names every check from 0 to M-1 exactly once.

The pass also marks, for every active slot, whether it is the first
occurrence of its variable in table order and whether it is the last. A
variable below N that appears in no slot is allowed; it keeps its prior.

Commit time
~~~~~~~~~~~

The check pass reads the table forward and, when the table passes, backward.
In the forward pass a row takes one cycle for each descriptor up to and
including its last valid descriptor, and one cycle when it has no valid
descriptor. F(r) is the sum of these cycles over rows 0 to r, and F is the
sum over all W rows. ``CODE_STATUS`` reads check pass running for exactly T
cycles, starting in the cycle after the commit request is performed, and the
``commit`` interrupt bit is set one cycle after ``CODE_STATUS`` changes.

==========================================  ==============
Outcome                                     T
==========================================  ==============
table passes                                F + W + 13
``DIMS``                                    2
row fault (0x11 to 0x17) in row r           F(r) + 6
``EDGES`` or ``CHECK_MISSING``              F + 7
==========================================  ==============

For a table that passes, F is M plus the number of idle rows. No commit
takes more than ``M_MAX + 2 * W_MAX + 12`` cycles.

Prior buffers
~~~~~~~~~~~~~

Two prior buffers hold one prior per variable. Buffer b starts at byte
``0x80000 + b * 0x10000``, and byte v of the buffer holds the prior of
variable v in bits [5:0] as a 6-bit two's complement value. Bits [7:6] are
ignored, and the value -32 is read as -31. Bytes at or above ``N_MAX`` in a
buffer are outside the map. Erased variables are given prior 0.

s_axi write and read rules
~~~~~~~~~~~~~~~~~~~~~~~~~~

The port takes one write burst at a time: ``s_axi_awready`` stays low from
an accepted address until the write response has been accepted. Bursts must
be INCR with ``AWSIZE`` 3 (8 bytes). A burst ends at ``WLAST``, and
``AWLEN`` is not checked against it. The address is aligned down to 8 bytes
and increments by 8 per beat. Byte strobes apply per byte. A slot index is
updated in the bytes strobed. Writing a nonzero value into the bits of a slot
index at or above bit ``log2(N_MAX)``, or of a check index at or above bit
``log2(M_MAX)``, is kept as an out-of-range index that the check pass
reports.

Each beat is judged alone. A beat is written only if its address lies in the
table or in a prior buffer, outside the reserved bytes, and the target is
free. A beat with no strobe set counts as written. Only bit 0 of the
layer-end byte is kept. The table is not free while any job is queued or running or while a
check pass runs. A prior buffer is not free while a queued or running job
uses it. The write response is ``OKAY`` when every beat of the burst was
written, and ``SLVERR`` otherwise. A burst that is not INCR or whose size is
not 8 bytes writes nothing and gets ``SLVERR``. All its beats are still
accepted until ``WLAST``.

Reads are not supported. Every read burst is answered with ``ARLEN+1`` beats
of zero data with ``SLVERR``, in order, one burst at a time.

Jobs
----

The host writes the per-job settings and then writes the tag to
``JOB_SUBMIT``. The submit write copies the settings into the job queue, so
later register writes affect only later jobs. The job queue holds up to four
jobs that have not yet started decoding.

=====================  ==========  ===========================================
Setting                Legal       Meaning
=====================  ==========  ===========================================
maximum iterations     1 to 255    plain-BP sweeps
trial iterations       1 to 255    sweeps per trial, when the search is on
depth                  0 to        search levels, 0 turns the search off
                       SNAPSHOTS
K                      0 to 16     candidates per level, 0 turns the search off
trial budget           any         total trials, 0 turns the search off
window                 1 to 8      sweeps of flip history counted
normalization          0 to 3      1, 7/8, 3/4, 5/8
prior buffer           0, 1
seed                   any         LFSR seed, 0 is loaded as 1
tag                    any         returned in the result, matched on s_axis
=====================  ==========  ===========================================

The search is on when depth, K and the budget are all nonzero. A submit
into a full queue is refused: no job is created and no result will appear,
and the refused interrupt bit and ``CNT_REFUSED`` are set. Otherwise the job
is queued. It is rejected at once, and will produce a result packet with
status rejected in its turn, when the code is not committed (error code
``0x01``, or the failed commit's error code when the state is failed), or else
when a setting is out of its legal range (``0x02``, ``SETTINGS``; trial
iterations are checked only when the search is on). A rejected job does not
wait for a syndrome.

Pairing syndromes with jobs
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A job that is queued, not rejected and not aborted, and has not received its
syndrome is a waiting job. Each syndrome packet carries its job's tag in
``s_axis_tuser[7:0]`` of every beat. Syndrome bits are packed 64 to a beat:
beat b bit i is the syndrome bit of check ``64b + i``. The last beat carries,
in ``s_axis_tuser[23:8]``, the number of syndrome bits in the packet, which
must equal M. Bits of the last beat at or above M are ignored.

At a packet boundary ``s_axis_tready`` is low while there is no waiting job
or no free syndrome buffer. A packet therefore never arrives before its job
can be compared. When it is high, the first beat's tag is compared with the
tags of all waiting jobs:

* If the oldest waiting job has the tag, the packet is its syndrome.
* If a younger waiting job has the tag (the oldest such job when tags
  repeat), every older waiting job is rejected with ``SYND_MISSING``
  (``0x04``) and the packet is the younger job's syndrome.
* Otherwise the whole packet is drained to ``TLAST``. It is counted in
  ``CNT_STRAY`` in the cycle after its first beat, so a counter clear
  performed in the first beat's cycle does not remove the count.

A syndrome packet must have exactly ``ceil(M/64)`` beats with ``TLAST`` on the
last and a bit count equal to M. A packet whose ``TLAST`` comes early, whose
beat ``ceil(M/64) - 1`` (its expected last beat, counting from beat 0) has no
``TLAST``, or whose bit count differs rejects its job with ``SYND_LENGTH``
(``0x03``). The rest of a long packet is drained to ``TLAST``. The job is
rejected at the beat where the fault is known. Tail beats of a packet cut by
a reset arrive as a new packet and are paired or drained by their tag like
any other.

The block has two syndrome buffers, so the next job's syndrome loads while
the current job decodes. A job holds a buffer from the cycle after its
packet's first beat. A job whose packet ended with its whole syndrome frees
the buffer in the cycle in which its result header is first valid on
``m_axis``, even when it was aborted. A job rejected with ``SYND_LENGTH`` or
aborted while its packet loads frees it in the cycle after the packet's
``TLAST``.

When ``SYND_TIMEOUT`` is nonzero, a job whose packet does not come is
rejected with ``SYND_TIMEOUT`` (``0x05``). A job is waiting from the cycle
after its submit write is performed. A cycle counts toward its limit when the
job is the oldest waiting job and at least one syndrome buffer is free in
that cycle. At a packet boundary these are exactly the cycles in which
``s_axis_tready`` is high, so cycles in which the block holds a packet back
never count. Cycles count while ``SYND_TIMEOUT`` is zero too, and a write to
it applies from the cycle after its perform cycle. The job is rejected in the
first counted cycle in which ``SYND_TIMEOUT`` is nonzero and its counted
cycles, that cycle included, number at least ``256 * SYND_TIMEOUT``, unless a
first beat that pairs with it or with a younger waiting job is taken in that
cycle, which wins. From the next cycle on the job is no longer waiting.

Order of completion
~~~~~~~~~~~~~~~~~~~

Jobs start and complete strictly in submission order. The oldest queued job
starts when the previous job's result packet has been sent completely and
the job is rejected, aborted or has its whole syndrome. A rejected or aborted
job completes at once with a result header only. A job with a syndrome
decodes and completes with a header and, where stated below, its correction.
The end of a result packet takes effect in the cycle after its last beat. In
that cycle ``done`` and ``error`` are set, the completion record (tag, status,
error code) is pushed into the completion queue (or dropped, setting the
overflow bit), and ``CNT_JOBS`` and ``CNT_FAILED`` count. The host pops the
completion queue by reading ``COMPL``.

Abort
~~~~~

A write of a tag to ``ABORT`` selects the oldest job with that tag that has
been submitted and whose result has not started. If no such job exists, the
write has no effect. An abort that arrives after its job has finished
therefore never touches a later job with another tag. A later job with the
same tag is selected by the rule above.

* A queued job that is already rejected (at its submit or at the syndrome
  intake) keeps its rejection. It completes rejected with its error code.
* A job that is still queued (waiting for its syndrome, loading it, or with
  its syndrome complete) or that is initializing is aborted at once. It
  completes in its turn with status aborted, error code zero and no
  correction. Its packet, if it has not started, is drained when it arrives.
* A decoding job ends at the first sweep boundary or pass end after the
  abort write, after that boundary's own decisions, and no pass is started
  for its last sweep. If a decision was success the job completes as
  success. Otherwise it completes with status aborted and the best hard
  decision of the job as the correction, with the job-wide minimum as best
  U. When no sweep of the job has been decided yet (the abort ends the job at
  the boundary of plain BP's first sweep), the job completes with status
  aborted, no correction and best U zero. An abort that arrives after a pass has ended
  and before the first row of the next trial is issued ends the job before
  that trial starts, and the trial is not counted. The cut-off is the
  trial's launch cycle, which comes 13 + p cycles after the pass summary
  (p levels popped, see `Cycle bound`_) and one cycle before the first row
  is issued. A write performed in the launch cycle or earlier ends the job
  there. A write performed in the cycle the first row is issued or later
  reaches the trial, which ends at its first sweep boundary. The result
  header is sent within two iteration cycles (``2 * IC``) of the abort
  write.

Results (m_axis)
----------------

Each job produces one packet: a two-beat header, followed by the correction
when the header's correction bit is set. ``m_axis_tuser`` carries the job's
tag on every beat and ``TLAST`` marks the last beat.

======  ==========  ==========================================================
Beat    Bits        Field
======  ==========  ==========================================================
0       [7:0]       tag
0       [11:8]      status: 0 success, 1 invalid, 2 aborted, 3 rejected
0       [12]        correction follows
0       [23:16]     error code (rejected jobs), otherwise zero
0       [31:24]     iterations, see `Stop rule`_
0       [47:32]     trials started
0       [63:48]     best U, zero on success
1       [23:0]      sweeps completed, plain BP and trials together
1       [63:24]     zero
======  ==========  ==========================================================

The correction is ``ceil(N/64)`` beats, beat b bit i holding the hard decision
of variable ``64b + i``. Bits at or above N are zero. The correction is
present for success, for invalid and for aborted jobs that had decided at
least one sweep. For every correction that is present, best U is the weight
of ``H e + s``, which is zero on success.

``iterations`` is the number of the plain-BP sweep that satisfied the
syndrome, or the maximum iterations when plain BP did not. ``sweeps`` counts
every sweep that reached its boundary, in plain BP and in trials, including
the sweep whose exact path found an earlier sweep satisfying, and excludes
the parity-only passes. For a rejected job, and for a job aborted before
decoding, iterations, trials, best U and sweeps are zero. A job aborted while
decoding reports the plain-BP sweeps completed so far as iterations (the
maximum iterations once the search has started), the trials started, the
sweeps completed and best U as stated under `Abort`_.

Decoding
--------

Number formats
~~~~~~~~~~~~~~

Priors and check-to-variable messages R are 6-bit two's complement values
limited to -31 to 31. Posteriors P are 8-bit and saturate at -127 and 127.
``sat6(x)`` limits x to -31 to 31 and ``sat8(x)`` limits it to -127 to 127.
The hard decision of a variable is 1 when its posterior is negative.

Initialization
~~~~~~~~~~~~~~

At the start of a job, for every variable v below N: P(v) = prior(v), the
previous hard decision h(v) = (prior(v) < 0), the flip history and the
unsatisfied-touch bit are zero. Every stored R is treated as zero during the
job's first sweep.

Sweep
~~~~~

A sweep processes rows 0 to W-1 in order. The checks of one row have
disjoint variables, so they are processed together. For a check c of weight
w with syndrome bit s(c) and variables v_0 to v_{w-1} in slot order, with
stored state (min1n, min2n, pos, sign_j) from its previous update:

1. ``R_old_j = 0`` in the job's first sweep, else ``(-1)^sign_j *
   (j == pos ? min2n : min1n)``.
2. ``Q_j = P(v_j) - R_old_j`` at full width and ``m_j = sat6(Q_j)``.
3. ``min1 = min |m_j|``, ``pos`` = the lowest j with ``|m_j| = min1``, and
   ``min2 = min over j != pos of |m_j|``, or 31 when w = 1.
4. ``S = s(c) xor (xor over all j of [m_j < 0])``.
5. ``min1n = norm(min1)``, ``min2n = norm(min2)``, ``sign_j = S xor [m_j < 0]``
   and ``R_new_j = (-1)^sign_j * (j == pos ? min2n : min1n)``.
6. ``P(v_j) = sat8(Q_j + R_new_j)``.

The state (min1n, min2n, pos, sign_j) is stored for the next sweep. Note that
``min1n <= min2n`` always holds. The normalization of a magnitude m (0 to 31)
is exact in the following shift-add forms:

====  ======  ==========================
Code  Factor  norm(m)
====  ======  ==========================
0     1       m
1     7/8     m - floor(m/8)
2     3/4     m - floor(m/4)
3     5/8     floor(m/2) + floor(m/8)
====  ======  ==========================

Hard decisions and parities
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Let ``hd_old_j = [P(v_j) < 0]`` before step 6, ``hd_new_j`` after it, and
``h(v_j)`` the stored previous hard decision read before the row's update.

* The fast parity of c is ``s(c) xor (xor of hd_new_j)``. The check is
  unsatisfied at its update when it is 1.
* The exact parity of c is ``s(c) xor (xor of h(v_j))``.
* A late flip happens at slot j when the slot is not the first occurrence of
  v_j and ``hd_new_j != hd_old_j``.
* The unsatisfied-touch bit of v_j becomes ``(first occurrence ? 0 :
  touch(v_j)) | exact parity of c``.
* At the last occurrence of v_j, after the touch update, v_j may offer itself
  as a candidate (see `Oscillation and candidates`_). Then ``flip = hd_new_j
  xor h(v_j)``, the history becomes ``{history[6:0], flip}``, and ``h(v_j) =
  hd_new_j``.

Because of the last rule, h(v) read anywhere in sweep k+1 is the final hard
decision of v in sweep k. Let e_k be the hard decision of every variable at
the end of sweep k. The exact parities of sweep k+1 are exactly ``H e_k + s``,
and the touch bit of v at its last occurrence in sweep k+1 is set exactly
when v belongs to a check that e_k leaves unsatisfied.

The unsatisfied count of sweep k is ``X_k``, the weight of ``H e_k + s``,
which is the number of checks with exact parity 1 in the next sweep of the
same phase or in the parity-only pass that follows sweep k. A phase is plain
BP (sweeps 1 to the maximum iterations) or one trial (sweeps 1 to the trial
iterations). Every minimum, snapshot, push and result field of the search
uses X. The count of checks unsatisfied at their update is used only by the
fast path.

Parity-only pass
~~~~~~~~~~~~~~~~

A parity-only pass processes rows 0 to W-1 like a sweep, with the exact
parities, the touch update and the offers of the rules above, but it changes
no posterior, no check state, no h(v) and no history, and it does not step
the LFSR. A pass follows the last sweep of every phase that ends without
success, so that this sweep is evaluated like any other.

Stop rule
~~~~~~~~~

Sweep j of a phase is decided one sweep late. At the boundary after sweep j
the decisions are taken in this order:

1. Exact path. If j >= 2 and ``X_{j-1} = 0``, e_{j-1} satisfies the
   syndrome. The job ends with success and e_{j-1} as the correction.
2. Fast path. If every check of sweep j was satisfied at its update and no
   late flip happened in sweep j, e_j satisfies the syndrome. The job ends
   with success and e_j as the correction.
3. Decision for sweep j-1, if j >= 2 (see `Minima and the best hard
   decision`_ and `Levels and trials`_).

Sweep 1 of a phase evaluates a state that is not decided again: the initial
state in plain BP, and in a trial the previous phase's last sweep, which its
pass has already decided. Its exact count, its offers and its list are
therefore discarded.

After the last sweep J of a phase that has not ended the job, a parity-only
pass runs. If ``X_J = 0`` the job ends with success and e_J. Otherwise the
decision for sweep J is taken at the end of the pass.

A successful plain-BP sweep k reports iterations = k, also when the exact
path of sweep k + 1 or the pass finds it. Success in a trial, or in the pass
after a trial, reports iterations equal to the maximum iterations.

Minima and the best hard decision
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The decision for a sweep k of any phase compares ``X_k`` with the job-wide
minimum, which starts above any value. If ``X_k`` is lower, the minimum
becomes ``X_k`` and the best hard decision becomes e_k. The best hard
decision is the correction of a job that ends without success.

A job that ends without success has status invalid, the best hard decision
as its correction and the job-wide minimum as best U, so best U is the weight
of ``H e + s`` for the returned correction e.

Variables that appear in no slot keep the hard decision of their prior.

Backtracking search
-------------------

Plain BP is level 0 of the search. When the search is on and plain BP ends
without success, the search runs forced-flip trials from saved states.

Oscillation and candidates
~~~~~~~~~~~~~~~~~~~~~~~~~~

At each last occurrence, in a sweep or in a pass, a variable whose
unsatisfied-touch bit is set after the slot's touch update offers itself with
its count, the number of ones in the newest ``window`` bits of its history
before the history update of that slot. A variable forced anywhere on the
current search path does not offer. The candidate list of sweep k is the
best ``K`` offers made during sweep k + 1 of the same phase, or during the
pass that follows sweep k, ranked by count (higher first), then by key
(higher first), then by variable index (lower first). The offers of sweep k
+ 1 therefore describe e_k, with the flip history up to sweep k.

The key comes from a 16-bit Fibonacci LFSR with feedback
``s[15] xor s[13] xor s[12] xor s[10]`` (x^16 + x^14 + x^13 + x^11 + 1)
shifted in at bit 0, ``s = {s[14:0], feedback}``. It is loaded with the seed
(0 loads as 1) at job start and steps once after every row of every sweep of
the job, in processing order. The parity-only pass does not step it. An offer
from slot j of a row gets ``key = s xor ((j * 0x9E37) mod 2^16)``, where s is
the LFSR value before the row's step (in a pass, the value the LFSR holds).

Levels and trials
~~~~~~~~~~~~~~~~~

A level d holds a base state (every posterior, every check state), its base
count U_d, its candidate list and the index of its next candidate.

* Level 0 is the plain-BP sweep with the lowest X (the first such sweep),
  with U_0 its X and its candidate list. The decision for a plain-BP sweep
  makes it the level-0 base when its X is below the X of every earlier
  plain-BP sweep.
* A trial at level d takes the next candidate v of the level. It restores the
  base state of level d and forces v: with p the prior of v from the job's
  prior buffer and ``f = +31`` if v's base hard decision is 1, else -31,
  ``P(v) = sat8(P_base(v) + f - p)``. The flip history, the previous hard
  decisions and the unsatisfied-touch bits are not restored; they continue
  from the previous sweep or pass. The trial runs up to ``trial iterations``
  sweeps under the stop rule above.
* The decision for a trial sweep k makes it the trial's best sweep when
  ``X_k`` is below the trial's running minimum, which starts at U_d and then
  follows the best sweep. If the trial ends without success and has a best
  sweep, and d + 1 is below the depth, level d + 1 is pushed with the best
  sweep's state, its X and its candidate list. The next trial runs at level
  d + 1. Otherwise the next trial takes the next candidate of level d.
* A level whose candidates are used up is popped, and the search continues
  with the next candidate of the level below. A level pushed with an empty
  list is popped at once. The search ends when level 0 is used up or when
  the number of trials started reaches the budget and the last trial has
  ended.

The variables forced on the current path are the candidates of the trials
that pushed the current levels, plus the current trial's own candidate. The
job-wide minimum and the best hard decision are updated by the decision for
every sweep, in plain BP and in trials.

Cycle bound
-----------

Let W be the committed row count, N the committed variable count, S the
build's ``SNAPSHOTS`` (4 large, 2 small), T the number of trials the job
started and ``ceil`` rounding up. The iteration cycle count and the restore
and fixed term are::

   IC = 2 * W + 25 + S
   RC = ceil(N / LANES) + T * IC + (W + 25 + S) + 1 + ceil(N / 64) + 4

Every job completes within ``(maximum iterations + budget * trial iterations)
* IC + RC`` cycles, counted from its latest reference event to the last beat
of its result packet, less every cycle in which ``m_axis_tvalid`` is high and
``m_axis_tready`` low. The reference events are the cycle its submit write is
performed, the last beat of its syndrome packet and the last beat of the
previous result packet. For a job that is rejected, or aborted while queued,
the rejection or the abort is also a reference event.

The terms come from the following latencies. A sweep takes at most 2W + 1
issue cycles, because each of its W rows stalls at most one cycle behind its
producer and the hold of the next sweep's first row at WB stops the issue for
one cycle.

The summary of a parity-only pass follows the issue of its last row by
exactly 6 cycles, and the summary of a sweep follows the issue of its last
row by 6 + e cycles, where the extra drain e is at most 3. The last row loses one cycle when the row
ahead of it stalls in RD while it waits in DE, one when the first row of its
own sweep is held at WB in front of it (tables of up to four rows), and one
when it stalls in RD itself. With W = 1 the row ahead is the previous
sweep's row, and the one row reaches WB in the cycle of the previous
summary, so it is never held and e is at most 2.

Every span in the table below is a plain difference of cycle numbers, so a
span from cycle a to cycle b is b - a cycles long.

=============================  ==============  ====================================
Step                           Cycles          Contents
=============================  ==============  ====================================
start                          at most 2       reference event to job start
initialization                 ceil(N/LANES)   one bank row a cycle, then the
                               + 1             first row is issued
sweep                          at most 2W + 1  issue of its first row to the
                                               issue of the next sweep's first
                                               row
restore window                 W + 26 + e + p  from the issue of a phase's last
                                               row to the issue of the next
                                               trial's first row
final pass and decision        W + 23 + e + p  from the issue of the last phase's
                                               last row to the end of the job
                                               (W + 12 + e without the search)
result                         ceil(N/64) + 3  end of the job to the last beat
=============================  ==============  ====================================

Here e is the extra drain of the phase's last sweep and p the number of
levels popped before the next candidate or the end of the search, at most
S - 1. The restore window holds the drain (6 + e), the parity-only pass (W
rows and 6 cycles to its summary), the wait for the pass's candidate list (9
cycles) and its save (1), the pops and the ready candidate (p + 1), the
candidate's prior read and launch (2) and the issue of the first row (1).

The bound charges IC for each sweep and for each restore window, and adds
the other steps of the table. The last sweep of a phase reaches the issue of
its last row within 2W of its 2W + 1 issue cycles, so the restore window is
charged only for the W + 25 + e + p cycles strictly between the two issues.
That is at most W + 27 + S, which is at most IC for every W of at least two.
For W = 1, e is at most 2 and the window is at most 27 + S, which equals IC.
For W = 2 the window is at most 29 + S, which also equals IC. The final pass
and decision is at most W + 25 + S, which is the term in RC.

Performance counters
--------------------

The counters cover completed sweeps only, so rows issued behind a sweep that
ends the job are not counted. For every sweep whose boundary decision is
made, ``PERF_SWEEPS`` adds one, ``PERF_SLOTS`` adds the active slots of its
W rows (the table's edge count), and ``PERF_CYCLES`` adds the cycles from
the issue of its first row through the issue of its last row. That span holds
the W issue cycles and every cycle in which the issue waits, for a row that
stalls in RD or for the one-cycle hold of a first row at WB (see `Cycle
bound`_). When no row stalls and W is 2 or more, the first row of every sweep
but the first of a phase is held. The hold falls inside the span of its own
sweep when W is 5 or more, inside the span of the next sweep when W is 3, and
outside every span when W is 2 or 4. With no stall, sweep j of a phase
therefore adds:

===========  =======  =======  =======
W            j = 1    j = 2    j >= 3
===========  =======  =======  =======
1, 2 or 4    W        W        W
3            W        W        W + 1
5 or more    W        W + 1    W + 1
===========  =======  =======  =======

The parity-only pass is not counted. The lane utilization per iteration of a run is
``PERF_SLOTS / (LANES * PERF_CYCLES)``, and ``PERF_SLOTS`` equals
``PERF_SWEEPS`` times the edge count for one committed table.

Requests that meet
------------------

===============================================  ==============================
Requests                                         Outcome
===============================================  ==============================
table write while a job is queued or running,    beat not written, SLVERR
or while a check pass runs
prior write to a buffer that a queued or         beat not written, SLVERR
running job uses
commit request while a job is queued or          refused
running or a pass runs
submit and a table write in the same cycle       the submit is performed first,
                                                 so the write is refused
submit and a commit request in the same cycle    cannot happen, s_axil takes
                                                 one write at a time
commit request and an accepted table write in    the write lands first and the
the same cycle                                   check pass reads the new table
ABORT write in the cycle a job starts            the abort reaches the started
                                                 job
abort at the boundary that would start the       the job ends aborted, the pass
parity-only pass                                 does not run
abort of a queued job and its packet's first     the packet is taken and
beat in the same cycle                           drained, not counted as stray
syndrome timeout and the waiting job's first     the packet is taken, no
beat in the same cycle                           timeout
syndrome timeout and an abort of the same job    rejected with ``SYND_TIMEOUT``,
in the same cycle                                not aborted
an interrupt event and a write-one-to-clear of   the bit stays set
the same bit in the same cycle
submit into a full queue                         refused, no result
abort write and the job's own completion         the abort does not reach a
                                                 job whose result has started,
                                                 see `Abort`_
abort write in the cycle of the pass summary     the job ends aborted, with the
or of the search's end that would end the job    correction, best U,
without success                                  iterations, trials and sweeps
                                                 of its invalid result
abort and a sweep boundary in the same cycle     the boundary's decision first
syndrome packet before its job is submitted      waits, TREADY low at the
                                                 boundary
packet whose tag matches a younger waiting job   older waiting jobs rejected
                                                 (``SYND_MISSING``)
two waiting jobs with the same tag               the older is paired first
``COMPL`` read and a completion push in the      the read returns the older
same cycle                                       record, the push is kept
counter clear and a count in the same cycle      the counter reads zero after
                                                 the clear
===============================================  ==============================
