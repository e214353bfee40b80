Sliding-window manager interface specification
==============================================

The sliding-window manager (``chv_win``) is a companion block of Chivilcoy-BP
that is used on its own. It sits between the readout and a decoder and turns
an endless stream of raw syndrome rounds into decoder jobs, one per window of
W rounds, and into committed corrections. After each window's result it
commits the window's first C rounds: their data corrections are folded into a
Pauli frame and sent as a commit packet, and the measurement corrections of
the last committed round correct the reference that the next window's
detection events are taken against. One instance handles one stabilizer type.

The decoder side speaks the job interface of Chivilcoy-BP (see the
Chivilcoy-BP interface specification, sections "Jobs", "Pairing syndromes with
jobs" and "Results"): a register write that submits a job, a tagged syndrome
packet and a tagged result packet. Any engine with that interface can stand in
for the decoder.

This document is the reference for the ports, the registers, the packet
formats and the stream rules. A transaction-level model built from it alone
predicts every syndrome packet, every commit packet and every frame bit.

Build parameters
----------------

Both builds come from the same RTL. The small build is selected by the define
``CHV_WIN_SMALL``.

=====================================  =======  =======
Parameter                              Large    Small
=====================================  =======  =======
``M_ROUND_MAX``, checks per round      1024     256
``N_FRAME_MAX``, qubits in the frame   2048     512
``W_MAX``, rounds per window           16       8
``WIN_CHECKS_MAX``, W m at most        2048     512
``WIN_VARS_MAX``, window variables N   4096     1024
``ROUND_SLOTS``, rounds in the ring    64       64
=====================================  =======  =======

Clock and reset
---------------

The block has one clock, ``clk``, specified at 64 MHz, and one synchronous
active-low reset, ``rst_n``. The manager and the decoder it drives must share
this reset.

From the first rising edge of ``clk`` at which ``rst_n`` is low until the end
of the first cycle after it rises, every ready and valid output and ``irq``
are low. A transfer in the cycle in which ``rst_n`` falls is abandoned with
the rest of the state. From the second cycle after reset every port may
accept a transfer.

Reset ends any stream, clears every register, the frame, the reference, the
ring state, the window counter and every counter among them, and abandons
any packet in progress on every port. The map memory keeps its contents, but
a start is refused until the map has been written again (``MAP_NOT_LOADED``).

A reset of one block alone leaves the pair out of step. A reset of the
manager alone, with the decoder running on, can leave a syndrome packet cut
short at the decoder, whose tail the decoder then takes from the manager's
next packet, and can leave a result of a job from before the reset on
``s_axis_res``. Because the window counter restarts at zero, such a result can
carry the tag of a window after the reset and be taken as its result, so the
frame can take a wrong correction. A reset of either block alone while a
write on ``m_axil`` is in progress, from its first transfer to its response,
can lose that write's response, and the manager then waits in the submit or
abort step until it is reset itself. It can also leave a response, or the
address or data of the write, over at the decoder, and the manager's next
write then completes on the old response or is performed with the old address
or data. At any other time a reset of the decoder alone discards the
outstanding job, and the window ends by the result timeout.

Ports
-----

All buses follow the AMBA AXI4-Lite and AXI4-Stream rules: a transfer happens
in a cycle in which valid and ready are both high, and a source never drops
valid or changes the payload before the transfer.

==========================  ====  =====  ======================================
Port                        Dir   Width  Function
==========================  ====  =====  ======================================
``clk``                     in    1      clock
``rst_n``                   in    1      synchronous reset, active low
``s_axil_awaddr``           in    15     register write address
``s_axil_awvalid``          in    1
``s_axil_awready``          out   1
``s_axil_wdata``            in    32
``s_axil_wstrb``            in    4      ignored, every write is a full word
``s_axil_wvalid``           in    1
``s_axil_wready``           out   1
``s_axil_bresp``            out   2
``s_axil_bvalid``           out   1
``s_axil_bready``           in    1
``s_axil_araddr``           in    15
``s_axil_arvalid``          in    1
``s_axil_arready``          out   1
``s_axil_rdata``            out   32
``s_axil_rresp``            out   2
``s_axil_rvalid``           out   1
``s_axil_rready``           in    1
``s_axis_round_tdata``      in    64     raw round bits
``s_axis_round_tuser``      in    1      last round of the stream, on the
                                         beat with ``TLAST``
``s_axis_round_tlast``      in    1
``s_axis_round_tvalid``     in    1
``s_axis_round_tready``     out   1
``m_axil_awaddr``           out   32     decoder register address
``m_axil_awvalid``          out   1
``m_axil_awready``          in    1
``m_axil_wdata``            out   32
``m_axil_wstrb``            out   4      always ``0xF``
``m_axil_wvalid``           out   1
``m_axil_wready``           in    1
``m_axil_bresp``            in    2
``m_axil_bvalid``           in    1
``m_axil_bready``           out   1
``m_axis_synd_tdata``       out   64     window syndrome bits
``m_axis_synd_tuser``       out   24     [7:0] tag, [23:8] bit count
``m_axis_synd_tlast``       out   1
``m_axis_synd_tvalid``      out   1
``m_axis_synd_tready``      in    1
``s_axis_res_tdata``        in    64     decoder result header and correction
``s_axis_res_tuser``        in    8      tag
``s_axis_res_tlast``        in    1
``s_axis_res_tvalid``       in    1
``s_axis_res_tready``       out   1
``m_axis_commit_tdata``     out   64     commit header and frame update
``m_axis_commit_tlast``     out   1
``m_axis_commit_tvalid``    out   1
``m_axis_commit_tready``    in    1
``irq``                     out   1      level interrupt
==========================  ====  =====  ======================================

The manager has no read channels on ``m_axil``. ``m_axis_synd`` connects to
the decoder's ``s_axis``, ``s_axis_res`` to the decoder's ``m_axis`` and
``m_axil`` to the decoder's ``s_axil`` (its low 12 address bits). No ready or
valid output depends combinationally on an input of the same port.

Registers (s_axil)
------------------

The register port accepts a read address and a write address and data
independently, one of each at a time, and performs one transaction at a time.
When a read and a write are both waiting, the read is performed first. A write
is performed when both its address and data have been accepted, and its
response follows in the next cycle. Bits ``[1:0]`` of an address are ignored.
A read or write of an offset that is not in the map below gets ``SLVERR``
(read data zero). A write to a read-only register is ignored and gets
``OKAY``. A write-only register or window reads as zero with ``OKAY``.

======  ==================  ====  =============================================
Offset  Name                Type  Fields
======  ==================  ====  =============================================
0x000   ``ID``              RO    ``0x4348574D``
0x004   ``BUILD0``          RO    [15:0] ``M_ROUND_MAX``, [31:16]
                                  ``N_FRAME_MAX``
0x008   ``BUILD1``          RO    [15:0] ``WIN_VARS_MAX``, [23:16] ``W_MAX``,
                                  [31:24] ``ROUND_SLOTS``
0x00C   ``BUILD2``          RO    [15:0] ``WIN_CHECKS_MAX``
0x010   ``CFG_M``           RW    [10:0] checks per round m
0x014   ``CFG_N``           RW    [11:0] qubits in the frame n
0x018   ``CFG_WINDOW``      RW    [4:0] rounds per window W, [12:8] rounds
                                  committed per window C
0x01C   ``CFG_VARS``        RW    [12:0] window variables N
0x020   ``CFG_MODE``        RW    [0] first round is the reference
0x024   ``DEC_BASE``        RW    [31:0] decoder register base address
0x028   ``RESULT_TIMEOUT``  RW    [23:0] result wait limit in units of 256
                                  cycles
0x02C   ``START``           WO    any write requests a start
0x030   ``STOP``            WO    any write requests a stop
0x034   ``STATUS``          RO    [1:0] state, [2] job outstanding, [3] last
                                  round received (cleared by reset and by an
                                  accepted start), [4] syndrome packet in
                                  progress, [14:8] slots in use, [23:16] tag of
                                  the next window
0x038   ``START_ERROR``     RO    [7:0] code of the last start request,
                                  [28:16] map entry of a map fault
0x03C   ``IRQ_STATUS``      W1C   [7:0], see below
0x040   ``IRQ_ENABLE``      RW    [7:0], same bits as ``IRQ_STATUS``
0x044   ``ROUNDS_IN``       RO    rounds received in the stream
0x048   ``ROUNDS_DONE``     RO    first round not yet committed (t0)
0x04C   ``CNT_ROUNDS``      RO    rounds written into the ring
0x050   ``CNT_BAD``         RO    rounds marked bad
0x054   ``CNT_DROPPED``     RO    round packets drained outside a stream
0x058   ``CNT_WINDOWS``     RO    window commit packets sent
0x05C   ``CNT_FAILED``      RO    window commit packets with the failure flag
0x060   ``CNT_STALE``       RO    result packets drained as stale
0x064   ``CNT_TIMEOUTS``    RO    windows ended by the result timeout
0x068   ``CNT_CLEAR``       WO    any write clears 0x04C to 0x064
0x400   ``FRAME``           RO    window of ``N_FRAME_MAX / 32`` words, word i
                                  holds frame bits 32i to 32i + 31
0x4000  ``MAP``             WO    window of ``WIN_VARS_MAX`` words, word v is
                                  the map entry of window variable v
======  ==================  ====  =============================================

The frame window ends at 0x4FF in the large build and at 0x43F in the small
build, the map window at 0x7FFF and at 0x4FFF. Offsets past them get
``SLVERR``.

Every RW register resets to zero except ``RESULT_TIMEOUT``, which resets to
``0x000080`` (32,768 cycles, 512 us). That is more than twice the decoder's
cycle bound at its reset settings (20 iterations, no search) for the largest
table of the decoder's large build. The host must raise it with the decoder's
trial budget. Counters are 32 bits and wrap. A counter, ``STATUS``,
``ROUNDS_IN`` and ``ROUNDS_DONE`` show an event at most four cycles after
the cycle of the transfer that made it. ``ROUNDS_IN`` and
``ROUNDS_DONE`` are 32 bits, count from zero at each start and wrap.

Settings (``CFG_M`` to ``RESULT_TIMEOUT``) and the map can be written only
while the state is idle. A write to them in any other state is ignored and
gets ``SLVERR``.

``STATUS`` state values are 0 idle, 1 start check, 2 running and 3 stopping.
Slots in use counts the rounds in the ring that are not yet committed,
including a round whose packet is arriving.

Interrupts
~~~~~~~~~~

``irq`` is the registered OR of ``IRQ_STATUS & IRQ_ENABLE``. Each bit of
``IRQ_STATUS`` is set at the end of the cycle of its event, so it reads as
one from the cycle after the event and ``irq`` rises one cycle later. A bit is
cleared by writing one to it, and a clearing write performed in the cycle of
an event that sets the bit leaves it set.

===  =================  =======================================================
Bit  Name               Set when
===  =================  =======================================================
0    ``COMMIT``         the last beat of any commit packet is sent
1    ``FAILED``         the last beat of a commit packet with the failure
                        flag is sent
2    ``END``            the last beat of a commit packet with the final flag
                        is sent
3    ``START_REFUSED``  a start request is refused
4    ``BAD_ROUND``      a round is marked bad
5    ``STALE``          a result packet is drained as stale
6    ``DROPPED``        a round packet is drained outside a stream
7    ``STARTED``        a start check passes and the stream runs
===  =================  =======================================================

Map
---

The map has one 32-bit entry for each decoder variable of the window, and
tells the manager what a correction bit means. It is the inverse of the
host's variable numbering.

=======  =========  ==========================================================
Bits     Field      Meaning
=======  =========  ==========================================================
[1:0]    kind       0 none, 1 data error, 2 measurement error, 3 illegal
[11:8]   round      window round, below W
[27:16]  index      qubit below n (data) or check below m (measurement)
=======  =========  ==========================================================

Bits not named are ignored, and so are the round and index of a kind-none
entry. The map is write-only, and a write of entry v at or above
``WIN_VARS_MAX`` gets ``SLVERR``.

Window matrix convention
~~~~~~~~~~~~~~~~~~~~~~~~

The host builds the window matrix that the decoder is loaded with, with W m
checks and N variables. Check ``r m + c`` is check c of window round r. The
columns are:

* a data error on qubit q in window round r (kind data, round r, index q),
  with the checks of q in round r;
* a measurement error of check c in window round r (kind measurement, round
  r, index c), with check c of rounds r and r + 1, or of round r alone when r
  is W - 1;
* a measurement error of check c before the window (kind none), with check c
  of round 0 alone.

The host numbers the columns in any order that the decoder's bank rules
need and writes the map to match. The last group lets the decoder explain at
weight one a detection event that an earlier window left at the lower edge of
this one. Columns can be left out, but a window whose syndrome no set of
columns explains will not be corrected.

Start
-----

A write to ``START`` while the state is idle starts the start check (state
1). The settings are checked first, in the order of the table below, and the
first fault refuses the start. Then the map entries 0 to N - 1 are read in
order, two a cycle, and the first entry with a fault refuses the start with
its code and entry number. Within an entry the kind is checked before the
round and the round before the index. The check takes at most
``ceil(N / 2) + 8`` cycles.

=====  ====================  ===============================================
Code   Name                  Fault
=====  ====================  ===============================================
0x00   ``NONE``              start accepted
0x01   ``BUSY``              state not idle
0x02   ``M_RANGE``           m is 0 or above ``M_ROUND_MAX``
0x03   ``N_RANGE``           n is 0 or above ``N_FRAME_MAX``
0x04   ``W_RANGE``           W is 0 or above ``W_MAX``
0x05   ``C_RANGE``           C is 0 or above W
0x06   ``CHECKS_RANGE``      W m is above ``WIN_CHECKS_MAX``
0x07   ``VARS_RANGE``        N is 0 or above ``WIN_VARS_MAX``
0x08   ``TIMEOUT_ZERO``      ``RESULT_TIMEOUT`` is 0
0x09   ``MAP_NOT_LOADED``    no map write since reset
0x0A   ``MAP_KIND``          an entry of kind 3
0x0B   ``MAP_ROUND``         a data or measurement entry with round not
                             below W
0x0C   ``MAP_INDEX``         a data entry with index not below n, or a
                             measurement entry with index not below m
=====  ====================  ===============================================

A refused start sets ``START_REFUSED``, writes its code (and, for a map
fault, the entry) to ``START_ERROR`` and changes nothing else. A start
request refused with ``BUSY`` has no other effect on the running stream. An
accepted start writes code 0 to ``START_ERROR``, clears the frame, the
reference, the frame update, the ring and ``ROUNDS_IN`` and ``ROUNDS_DONE``,
sets ``STARTED`` and enters the running state. The window counter is not
cleared.

Stream rules
------------

Rounds
~~~~~~

A round is one ``s_axis_round`` packet of exactly ``ceil(m / 64)`` beats,
with ``TLAST`` on the last. Beat b bit i is the outcome of check ``64 b + i``.
Bits of the last beat at or above m are ignored. ``TUSER`` on the beat with
``TLAST`` marks the last round of the stream.

The rounds of a stream are numbered from 0 in arrival order. Round t is
written into ring slot ``t mod 64``, at one beat a cycle. A round whose
``TLAST`` comes before beat ``ceil(m / 64) - 1``, or whose beat
``ceil(m / 64) - 1`` has no ``TLAST``, is a bad round. The rest of a long
round is drained to ``TLAST``, and the last-round flag is taken from the
``TLAST`` beat of a bad round too. A bad round takes its slot and its round
number, is counted in ``CNT_ROUNDS`` and ``CNT_BAD`` and sets ``BAD_ROUND``.

``s_axis_round_tready`` is high in the running state, except at the first
beat of a round while all 64 slots hold rounds that are not committed. In
the start-check state it is low, so a round that arrives during the check
waits. In the idle and stopping states, and in the running state after the
last round has been received, every round packet is drained to ``TLAST``,
counted in ``CNT_DROPPED`` and sets ``DROPPED``. A slot that a commit frees
can take a round from the cycle after the commit's decision.

Reference and detection events
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The manager keeps a reference of m bits, the raw outcome that the next
window's first round is compared with. At the start of a stream the
reference is zero. When ``CFG_MODE[0]`` is set, round 0 of the stream is the
reference round instead. From the cycle after its ``TLAST`` transfer, t0
is 1 and its slot is free, and within ``ceil(m / 64) + 8`` cycles the
reference takes its raw bits (zero when it is bad). The stream's windows start
at round 1, and the first window is formed only after the reference has been
taken. The reference round is neither decoded nor committed.

The detection events of a window at rounds t0 to t0 + W - 1 are formed from
the raw rounds. With ``prev`` starting at the reference, for window round r =
0 to W - 1:

* ``raw = prev`` when round t0 + r is bad or past the last round of the
  stream, and ``raw`` = the round's ring slot otherwise;
* ``events(r) = raw XOR prev``, then ``prev = raw``;
* at r = C' - 1 the window's boundary takes ``raw``.

Here C' is the window's committed round count, C or fewer in the final
window. The reference itself changes only at a commit.

Windows and final window
~~~~~~~~~~~~~~~~~~~~~~~~

The first window starts at round 0 (round 1 in reference mode). Let t0 be the
first round that is not committed and L the number of rounds of the stream,
known once the round with the last-round flag has arrived. A window is
formed when rounds t0 to t0 + W - 1 have all arrived, or when the last round
has arrived. When the last round has arrived and t0 + W is at least L, the
window holds the last round and is the final window: its committed round
count C' is L - t0 and its rounds past L - 1 count as past the last round.
Otherwise C' is C.

A stream in reference mode whose only round is the reference ends at once
with a header-only commit packet with the final flag, zero rounds committed,
decoder status 15, tag 0 and no decoder job.

Windows are strictly sequential. A window is formed only after the previous
window's commit packet has been sent completely, so at most one decoder job
is outstanding.

Commit
~~~~~~

The window's result decides whether the window is corrected or failed (see
`Results`_). A corrected window commits its correction:

* every set correction bit whose map entry is a data error with round below
  C' toggles bit ``index`` of the frame update;
* every set correction bit whose map entry is a measurement error with round
  C' - 1 toggles bit ``index`` of the boundary;
* every other set bit is ignored;
* the frame takes ``frame XOR update`` and the reference takes the boundary.

A failed window commits a zero update and leaves the frame and the reference
as they were. In both cases t0 advances by C', the C' slots are freed, and
the commit packet is sent. The frame update is cleared when the commit
packet's last beat has been sent. A window that follows a failed window
therefore sees, in its first round, the events of the failed rounds folded
into one round against the old reference, and the round-0 columns of the
window matrix explain them.

The final window's commit packet carries the final flag, and the stream ends
(state idle) when its last beat has been sent. The frame keeps its value
until the next start, and the host reads it through the ``FRAME`` window.

Decoder side
------------

Window tags
~~~~~~~~~~~

The manager keeps a window counter that counts every window formed, across
streams, and is cleared only by reset. A window's tag is the counter's low 8
bits. A syndrome packet or a result left over from any of the 255 windows
before never carries the tag of the window that is waiting.

Submit
~~~~~~

For each window the manager writes the tag to the decoder's ``JOB_SUBMIT``
register at ``DEC_BASE + 0x044`` (address and data offered together,
``WSTRB`` all ones). A response other than ``OKAY`` is a submit error: the
window fails with no job outstanding and no syndrome packet is sent. After an
``OKAY`` response the job is outstanding and the window's syndrome packet is
sent.

The host must have loaded and committed the window matrix on the decoder
with N variables and W m checks, and set the decoder's job settings, before
the start. The manager neither reads nor checks them.

Syndrome packet
~~~~~~~~~~~~~~~

The packet holds the W m detection events of the window: bit ``r m + c`` is
``events(r)`` bit c, and packet bit j is beat ``j / 64`` bit ``j mod 64``. It
has ``ceil(W m / 64)`` beats, with ``TLAST`` on the last, and bits of the last
beat at or above W m are zero. Every beat carries the tag in
``m_axis_synd_tuser[7:0]`` and W m in ``m_axis_synd_tuser[23:8]``.

Once the window's job is dead (its result header has been accepted, it has
timed out, or a stop has aborted it), the rest of an unfinished packet is sent
as zero beats, with the same ``TUSER`` and the same beat count, and the ring
is not read for it. Under the AXI4-Stream rules a beat that has been
presented cannot be withdrawn, so a packet whose job was rejected at the
decoder stays presented until the decoder takes it, which it does after the
next submit (and drains it as stray). A packet that is still presented when
the next window is formed holds back the next window's packet, not its
submit. Every submit that gets ``OKAY`` is followed by its packet, in window
order, and a stop discards none of them. Up to four packets of dead jobs can
wait behind a presented packet, and while four wait no window is formed. A stop leaves such a packet presented until the decoder takes it
after a later submit, or until a reset.

Results
~~~~~~~

A result packet is taken from ``s_axis_res`` at one beat a cycle. Its tag is
``s_axis_res_tuser`` of the first beat. A packet whose tag is not the tag of
the outstanding job, or that arrives while no job is outstanding, is drained
to ``TLAST``, counted in ``CNT_STALE`` and sets ``STALE``. A packet with the
outstanding tag is the window's result, in the decoder's format: a two-beat
header (beat 0: [11:8] status, [12] correction follows, [23:16] error code,
[31:24] iterations, [47:32] trials, [63:48] best U) and, when bit 12 is set, a
correction of ``ceil(N / 64)`` beats in which beat b bit i is variable
``64 b + i``.

Each set correction bit below N is looked up in the map. A correction beat
takes one cycle, plus one cycle for each set bit below N after its first, and
``s_axis_res_tready`` is low in the extra cycles. Bits at or above N are
ignored.

The result is judged in this order, and the first rule that applies decides
the window:

======================================================  =====================
Result                                                  Window
======================================================  =====================
``TLAST`` on beat 0, or on another beat than the last   failed, cause
of ``2 + ceil(N / 64)`` beats (correction) or of 2      ``RESULT_FORMAT``
beats (no correction), or status above 3
status 3, rejected                                      failed, cause
                                                        ``REJECTED``
status 0, 1 or 2 with no correction                     failed, cause
                                                        ``NO_CORRECTION``
status 0 (success), 1 (invalid) or 2 (aborted) with a   corrected
correction
======================================================  =====================

A long packet is drained to ``TLAST`` before the window is decided. The
header's decoder status, error code, iterations, trials and best U are copied
into the commit header whatever the outcome.

Result timeout
~~~~~~~~~~~~~~

Let s be the cycle of the submit's write response transfer and T the value
of ``RESULT_TIMEOUT``. A job whose result header has not been accepted by
cycle s + 256 T - 1 times out in cycle s + 256 T: the manager writes the tag
to the decoder's ``ABORT`` register at ``DEC_BASE + 0x048``, and once that
write's response has arrived (whatever its value) the window fails with
cause ``TIMEOUT`` and is counted in ``CNT_TIMEOUTS``. The job's result, which
the decoder sends later, is drained as stale. The timeout cannot be turned
off.

Stop
----

A write to ``STOP`` performed in the running state requests a stop, which
takes effect in the cycle in which the write response is first valid (cycle
p) unless the stream has ended by then. A write performed in the cycle of the
last beat of the final window's commit packet, or of the empty end packet,
therefore has no effect, because the state is idle in cycle p. A write
performed in any other state has no effect either. A stop that takes effect
shows the stopping state from cycle p. What happens depends on the window at
cycle p:

* No job outstanding and no submit write in progress (waiting for rounds,
  loading the reference, or between windows): the stream stops at once.
* A submit write in progress (its AW or W valid was high in cycle p or
  earlier): the manager waits for its response. After
  ``OKAY`` it proceeds as in the next case, and after an error the stream
  stops.
* A job outstanding whose result header was not accepted before cycle p: the
  manager writes the tag to ``ABORT``, and waits for a result with the tag,
  which it drains without committing it (counted in ``CNT_STALE``), or for
  256 T cycles after the abort's write response, whichever comes first. Then
  the stream stops.
* A result header accepted before cycle p, a job that timed out before cycle
  p, or a commit packet in progress: the window is completed and its commit
  packet sent as usual. Then the stream stops. This holds for the final
  window's packet and the empty end of a reference-only stream too, so the
  stop packet follows them.

The stream stops with a header-only commit packet with the stop and final
flags, the first round t0, zero rounds committed, decoder status 15 and tag
0. When its last beat has been sent, the state is idle, the ring is dropped
and the frame keeps its value. The stopping state lasts from cycle p to that
beat.

Commit packet (m_axis_commit)
-----------------------------

Each window sends one packet: a two-beat header and ``ceil(n / 64)`` update
beats, in which beat b bit i is the frame update of qubit ``64 b + i`` (zero
for a failed window, zero at or above n). A stop, and the end of a stream
with no window, send the header alone. ``TLAST`` marks the last beat.

======  ==========  ==========================================================
Beat    Bits        Field
======  ==========  ==========================================================
0       [7:0]       tag of the window's job
0       [11:8]      decoder status, 15 when no result header was taken
0       [12]        correction committed
0       [13]        bad round: a real round of the window was bad, or the
                    reference round was bad and this is the stream's first
                    window
0       [14]        failure
0       [15]        timeout
0       [16]        final
0       [17]        stop
0       [23:18]     zero
0       [31:24]     failure cause
0       [39:32]     decoder error code
0       [47:40]     decoder iterations
0       [63:48]     decoder trials
1       [31:0]      first committed round t0
1       [39:32]     rounds committed C'
1       [55:40]     decoder best U
1       [63:56]     zero
======  ==========  ==========================================================

Decoder fields are zero when no result header was taken. Failure causes are
0 none, 1 ``REJECTED``, 2 ``NO_CORRECTION``, 3 ``RESULT_FORMAT``, 4
``SUBMIT_ERROR`` and 5 ``TIMEOUT``. A failure flag is set exactly when the
cause is not zero, and the timeout flag exactly when the cause is
``TIMEOUT``.

Requests that meet
------------------

========================================  =====================================
Requests                                  Outcome
========================================  =====================================
stop, and a result header in the same     a header accepted before cycle p is
cycle                                     committed as usual, one accepted in
                                          cycle p or later is drained
start while stopping or checking          refused with ``BUSY``
two starts                                the second is refused with ``BUSY``
stop while idle, checking or stopping     no effect
stop performed in the cycle of the last   no effect, because the state is idle
beat of a final or empty end packet       in cycle p
round at the first beat in the cycle a    the round waits one cycle, because
commit frees slots of a full ring         the slot is free from the cycle
                                          after the decision
setting or map write while not idle       ``SLVERR``, no effect
frame read during a commit                the word before or after the commit
                                          whole; a read of several words can
                                          mix windows
result header in the timeout cycle        drained as stale
result in the cycle its job's submit      cannot occur: the job is
response arrives                          outstanding only after the response
========================================  =====================================

Cycle bound
-----------

The manager adds a bounded number of its own cycles to each window. Let the
window's span run from its start, the later of the cycle after the
previous commit packet's last beat (or after the reference load, or the
start check, for the first window) and the cycle after the ``TLAST`` transfer
of its last real round, to the cycle of its commit packet's last beat. The
manager's cycles are the span less the cycles in which the manager waits on
another party:

* cycles in which a valid output of ``m_axil`` (AW or W), ``m_axis_synd`` or
  ``m_axis_commit`` is high and its ready low;
* cycles from the last of the submit's or abort's AW and W transfers to its
  write response transfer;
* cycles from the last beat of the window's syndrome packet (or from the
  submit's response, when no beat was sent) to the first cycle in which the
  window's result presents its first beat, and the cycles to the timeout when
  none comes;
* cycles within the result packet in which ``s_axis_res_tvalid`` is low.

For every window::

   manager cycles <= W * ceil(m / 64) + ceil(N / 64) + ceil(n / 64) + X + D + WIN_FIXED

where X is the sum over the correction beats of the set bits below N after
the first in each beat, D is the number of beats of an earlier window's
packet that are sent within the span, and ``WIN_FIXED`` is 40.
