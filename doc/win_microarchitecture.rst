Sliding-window manager microarchitecture
========================================

The manager is a small controller around two memories and three wide
registers. The intake writes rounds into the ring, the sequencer forms one
window at a time, the submit unit starts the decoder's job, the build unit
reads the window's rounds from the ring and sends the detection events, the
scatter unit takes the result and toggles bits of the frame update and the
boundary through the map, and the commit unit applies the window and sends
the commit packet. Every unit runs from one clock and one synchronous
active-low reset. ``chv_win_top`` holds the ring and the map behind the RAM
wrappers, the map's port select and the unit instances, and its wire names
are the interface names used below. Widths are the names of
``chv_win_defs.vh`` without the ``CHV_WIN_`` prefix.

Units
-----

=====================  ========================================================
Unit                   Contents
=====================  ========================================================
``chv_win_regs``       s_axil front end (``chv_axil_slave``), settings, start
                       check and map walk, map write path, frame read path,
                       status, counters, interrupt
``chv_win_intake``     s_axis_round, length check and drain, ring writes, slot
                       bad flags, round counters, last-round flag, backpressure
``chv_win_seq``        stream state, t0, window counter, window formation and
                       final-window decision, result timeout, stop, decision
``chv_win_submit``     m_axil write master for ``JOB_SUBMIT`` and ``ABORT``
``chv_win_build``      previous-round and boundary registers, ring reads,
                       detection events, bit packer, m_axis_synd, dead-packet
                       completion
``chv_win_scatter``    s_axis_res, tag match, header and length checks, set-bit
                       walk, map reads, update and boundary toggles
``chv_win_commit``     frame, frame update and reference registers, commit
                       packet on m_axis_commit
``chv_win_top``        ring (``chv_ram_2p``), map (``chv_ram_1p``), map port
                       select, instances
=====================  ========================================================

Memories
--------

=======  ==================================  ===========  ====================
Store    Organization                        Wrapper      Owners
=======  ==================================  ===========  ====================
ring     ``RING_DEPTH`` x 64, word ``slot *  chv_ram_2p   intake writes, build
         ROUND_WORDS + beat``                             reads
map      ``MAP_WORDS`` x 64, entry v in      chv_ram_1p   regs while the
         word ``v / 2``, half ``v mod 2``                 sequencer is idle,
                                                          scatter otherwise
=======  ==================================  ===========  ====================

Both wrappers return read data in the cycle after the read. The large ring
maps to two 1024 x 32 two-port macros and the large map to one 2048 x 64
single-port macro (the small build: two 256 x 32 and one 512 x 64).

The map's port is given to ``chv_win_regs`` while ``seq_state`` is idle (host
writes and the start walk) and to ``chv_win_scatter`` otherwise. The scatter
reads the map only for a live job, so the select never changes under a read
in flight.

Interfaces
----------

Every pulse is high for one cycle. Every signal in the tables is driven from
a register of its source unit unless the table says combinational.

Settings and stream control
~~~~~~~~~~~~~~~~~~~~~~~~~~~

==================  ===================  ======================================
Signal              From, to             Meaning
==================  ===================  ======================================
``cfg_m``           regs, all            m, ``M_W`` bits
``cfg_n``           regs, commit         n, ``N_W`` bits
``cfg_w``           regs, seq, build     W, ``W_W`` bits
``cfg_c``           regs, seq            C, ``W_W`` bits
``cfg_vars``        regs, scatter        N, ``VARS_W`` bits
``cfg_ref_mode``    regs, seq            first round is the reference
``cfg_dec_base``    regs, submit         decoder base address, 32 bits
``cfg_timeout``     regs, seq            ``TIMEOUT_W`` bits
``checking``        regs, intake         start check running (intake holds)
``stream_start``    regs, all            the start check passed: clear the
                                         stream state and run
``stop_req``        regs, seq            registered pulse in the cycle in
                                         which the STOP write's BVALID rises
                                         (cycle p), for a write performed while
                                         ``seq_state`` is running, dropped by
                                         seq if its state is idle in cycle p
``seq_state``       seq, regs, intake,   ``STATE_IDLE``, ``STATE_RUN`` or
                    top                  ``STATE_STOP``; regs reports
                                         ``STATE_CHECK`` while ``checking``;
                                         combinational, ``STATE_STOP`` from
                                         cycle p
==================  ===================  ======================================

Intake and ring
~~~~~~~~~~~~~~~

====================  ===================  ====================================
Signal                From, to             Meaning
====================  ===================  ====================================
``t0``                seq, intake, regs    first round not committed,
                                           ``ROUND_W`` bits; in reference
                                           mode 1 from the cycle after the
                                           reference round's ``TLAST``
``rounds_in``         intake, regs         rounds whose first beat was taken
``rounds_done``       intake, seq          rounds whose ``TLAST`` was taken
``last_received``     intake, seq, regs    the round with the last flag is
                                           done; ``rounds_done`` is then L
``slot_bad``          intake, seq, build   ``SLOTS`` bits, bad flag of each
                                           slot, valid from the round's
                                           ``TLAST``
``round_written``     intake, regs         a round's ``TLAST`` was taken
``round_bad``         intake, regs         that round is bad
``round_dropped``     intake, regs         a drained packet's ``TLAST``
``ring_wr_en``,       intake, top          ring write port
``ring_wr_addr``,
``ring_wr_data``
====================  ===================  ====================================

Slots in use are ``rounds_in - t0``. ``s_axis_round_tready`` is low at a
first beat when that difference is ``SLOTS``; within a round it is high. The
intake computes it from registers, so a slot freed by the decision (t0 moves
at the end of the decision cycle) takes a round from the next cycle.

Window, submit and timeout
~~~~~~~~~~~~~~~~~~~~~~~~~~

====================  ===================  ====================================
Signal                From, to             Meaning
====================  ===================  ====================================
``sub_req``           seq, submit          write the tag to ``JOB_SUBMIT``
                                           (``sub_abort`` low) or ``ABORT``;
                                           combinational in the formation
                                           cycle for a submit
``sub_abort``,        seq, submit          held with ``sub_req``
``sub_tag``
``sub_ready``         submit, seq          no write in progress
``sub_done``,         submit, seq          write response taken, ``OKAY`` or
``sub_okay``                               not, in the cycle after the
                                           response (the timer's cycle s)
``next_tag``          seq, regs            window counter, low 8 bits
``job_outstanding``   seq, regs            a submitted job has no result yet
====================  ===================  ====================================

The sequencer forms a window when the previous commit packet has ended and
the rounds are in (see the interface specification, "Windows and final
window"). It latches the window's parameters: slot of t0, committed rounds
C', real rounds (W, or L - t0 in the final window), the final flag and the
bad flag (OR of ``slot_bad`` over the real rounds, and the reference round's
bad flag for the first window). The timer counts from the submit's response
and the job times out in the cycle the count reaches ``256 * cfg_timeout``.

Build
~~~~~

====================  ===================  ====================================
Signal                From, to             Meaning
====================  ===================  ====================================
``build_start``       seq, build           start a packet (or a reference
                                           load)
``build_slot``        seq, build           slot of window round 0
``build_real``        seq, build           real rounds, 1 to W
``build_capture``     seq, build           window round whose raw word is
                                           captured into the boundary (C' - 1,
                                           or 0 for a reference load)
``build_ref_only``    seq, build           reference load: read round 0 into
                                           the boundary, send nothing
``build_tag``         seq, build           window tag
``build_bits``        seq, build           W m of the packet (``BITS_W``), for
                                           ``TUSER`` and the beat count; a
                                           parked packet keeps its own
``build_ready``       build, seq           no packet or load in progress
``build_done``        build, seq           packet's last beat sent or load
                                           finished (the boundary is whole
                                           from the next cycle)
``build_busy``        build, regs          a packet is in progress
``job_dead``          seq, build           level, combinational: complete the
                                           current packet with zero beats;
                                           high from the cycle of the header,
                                           the timeout or the stop
``reference``         commit, build        ``M_ROUND_MAX`` bits
``boundary``          build, commit        ``M_ROUND_MAX`` bits
``ring_rd_en``,       build, top           ring read port, enable and address
``ring_rd_addr``,                          combinational (the enable follows
``ring_rd_data``                           the packer stall)
====================  ===================  ====================================

The build reads one ring word a cycle, round after round, each round starting
on a new word: ``ceil(m / 64)`` reads a round for W rounds. A word of a round
past ``build_real``, or of a slot whose ``slot_bad`` is set, is not read; its
raw value is the previous register's word. The events word ``raw XOR prev``,
cut to the round's m bits, enters a 192-bit packer at bit offset ``r m + 64
w`` of the packet, and a beat leaves the packer whenever 64 bits are ready or
the packet's last bit is in. The packer takes a word while it holds at most
128 bits, so the reads stall on its fill register alone and not on
``m_axis_synd_tready`` within the cycle, and a skid keeps the read in flight.
A read takes one cycle, so the read pipeline is ring address, ring data,
events and packer, and the packet ends at most four cycles after its last
read.

When ``job_dead`` is high, the next beat of the packet is zero, and from the
following cycle the build stops reading and capturing and sends the remaining
beats as zeros. ``build_ready`` stays low until
that packet has ended, so a held packet holds back the next window's packet
but not its submit.

The sequencer can form a window while the previous window's packet has not
started behind a held one. That packet's job is dead by then, so the
sequencer parks only its tag, up to three, and later starts it with
``job_dead`` high. Packets leave in window order and none is dropped, not even
by a stop. With three tags parked and the latest window's packet not started,
four packets wait and no window is formed.

A reference load is accepted while a dead packet of an earlier stream is
still presented, because in reference mode the decoder takes that packet only
after the next submit, which follows the load. The load uses the read
pipeline alone and ignores ``job_dead``. The end of the dead packet during a
load gives no ``build_done``, so that ``build_done`` reports the load.

Result and scatter
~~~~~~~~~~~~~~~~~~

====================  ===================  ====================================
Signal                From, to             Meaning
====================  ===================  ====================================
``job_live``          seq, scatter         combinational: the outstanding job
                                           can still take its result header;
                                           low in the stop cycle p and the
                                           timeout cycle
``job_tag``           seq, scatter         outstanding tag
``job_commit``        seq, scatter         C' of the outstanding window
``header_accept``     scatter, seq         combinational: the job's first beat
                                           is taken in this cycle
``res_header``        scatter, seq         the job's first beat was accepted,
                                           in the cycle after its transfer
``res_done``          scatter, seq         the job's packet has been processed
                                           to ``TLAST``; outcome below is valid
``res_corrected``     scatter, seq         commit the correction
``res_cause``         scatter, seq         ``CAUSE_*``, 0 when corrected
``res_status``,       scatter, seq         decoder header fields
``res_err``,
``res_iter``,
``res_trials``,
``res_best_u``
``res_stale``,        scatter, seq, regs   a packet was drained as stale, with
``res_stale_tag``                          its tag
``update_toggle``,    scatter, commit      toggle frame update bit
``update_index``                           ``update_index`` (``QUBIT_W``)
``boundary_toggle``,  scatter, build       toggle boundary bit
``boundary_index``                         ``boundary_index`` (``CHK_W``)
``map_rd_en``,        scatter, top         map read port, combinational from
``map_rd_addr``                            the holding register
``map_rd_data``       top, scatter, regs   map read data, 64 bits
====================  ===================  ====================================

The scatter takes one correction beat a cycle into a holding register and
walks its set bits below N lowest first, one a cycle, with
``s_axis_res_tready`` low while more than one remains. Each set bit reads the
map word of its variable, and in the next cycle the entry's half is decoded
and one toggle is issued. The update and boundary toggles of a failed window
are discarded by the commit unit, so the scatter does not have to undo them.

Commit
~~~~~~

====================  ===================  ====================================
Signal                From, to             Meaning
====================  ===================  ====================================
``cmt_req``           seq, commit          commit the window (decision cycle)
``cmt_header_only``   seq, commit, regs    stop or empty stream packet
``cmt_corrected``     seq, commit          apply update and boundary
``cmt_tag``,          seq, commit          commit header fields, held from
``cmt_status``,                            ``cmt_req`` to ``cmt_done``;
``cmt_cause``,                             ``cmt_cause`` also to regs
``cmt_bad``,
``cmt_final``,
``cmt_stop``,
``cmt_err``,
``cmt_iter``,
``cmt_trials``,
``cmt_round``,
``cmt_count``,
``cmt_best_u``
``ref_load``          seq, commit          reference takes the boundary
                                           (reference round)
``cmt_done``          commit, seq, regs    combinational: the last beat's
                                           transfer, with ``cmt_failed`` and
                                           ``cmt_final_sent`` for the
                                           interrupt and counters
``frame_word_index``  regs, commit         frame word read by the host,
                                           combinational from the front end's
                                           read address
``frame_word``        commit, regs         combinational, 32 bits
====================  ===================  ====================================

The registers set the interrupt bits in the ``cmt_done`` cycle but count the
packet in ``CNT_WINDOWS``, ``CNT_FAILED`` and ``CNT_TIMEOUTS`` one cycle later,
because ``cmt_done`` follows ``m_axis_commit_tready`` late in its cycle.

In the ``cmt_req`` cycle a corrected window's update is XORed into the frame
and the boundary is copied into the reference. The packet then sends the two
header beats and the update beats (zeros for a failed window) from the update
register, one a cycle. The update register is cleared in the cycle after the
last beat, so that ``m_axis_commit_tready`` does not reach every update bit,
and neither a toggle nor a corrected commit can come in that cycle.

Start check
-----------

A START write while ``seq_state`` is idle and no check runs raises
``checking``. The settings are compared in the code order of the interface
specification in the first cycle. Then the walk reads map words 0 to
``ceil(N / 2) - 1`` one a cycle, decodes both entries of the word in the
cycle after (an odd N ignores the upper half of the last word), and a
registered fault flag with its code and entry stops the walk. The start is
accepted or refused in the cycle after the last entry's decode, and
``stream_start`` is pulsed for an accepted start. ``checking`` stays high in
the ``stream_start`` cycle, so the intake sees no idle cycle before the
running state.

The registers drive the map through a port of their own, which the top
selects while ``seq_state`` is idle. A host write of entry v writes half v
mod 2 of word v / 2 in the cycle after the register write.

====================  ===================  ====================================
Signal                From, to             Meaning
====================  ===================  ====================================
``regs_map_en``,      regs, top            map port of the registers: walk
``regs_map_we``,                           reads and host writes
``regs_map_addr``
``regs_map_wdata``,   regs, top            entry in both halves, mask selects
``regs_map_wmask``                         the half
====================  ===================  ====================================

Cycle bound
-----------

The terms of the bound in the interface specification come from these
latencies: the decision to the commit packet's first beat (2 cycles), the
window's formation to the submit's AW and W valid (2), the submit's response
to the build's first read (2), the last read to the last beat (4), a result
beat to its last toggle (2), and the result's ``TLAST`` to the decision (3).
With the two header beats of the result and of the commit packet they sum to
well under ``WIN_FIXED``.
