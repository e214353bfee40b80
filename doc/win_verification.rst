Sliding-window manager verification plan
========================================

The manager testbench drives ``chv_win_top`` through its six bus ports and
compares every decoder write, every syndrome packet and every commit packet
with a transaction-level model. The model is written from the manager
interface specification alone. A responder stands in for the decoder and
answers each window in a mode chosen by the test, and in the default mode it
returns the true correction worked out from the injected errors, so the final
frame can be compared with the errors themselves. A system testbench connects
the manager to the decoder and runs streams of the case files, whose
logical error rates come from a Python reference written independently of
both.

Testbench
---------

The testbench is class-based SystemVerilog without UVM and runs in both
builds. The define ``CHV_WIN_SMALL`` on the compile line selects the small
build. The file list ``dv/win/tb_win_top.f`` holds the testbench and the
bound checkers, and the RTL file list of the build is placed in front of it.

===============================  ==============================================
File                             Contents
===============================  ==============================================
``dv/win/chv_win_if.sv``         port interfaces, cycle and reset counters
``dv/win/chv_win_tb_pkg.sv``     build constants, register offsets, codes
``dv/win/chv_win_model.svh``     transaction-level model
``dv/win/chv_win_drivers.svh``   knobs, answer modes, random streams, register
                                 master, round source, commit sink, decoder
                                 responder
``dv/win/chv_win_env.svh``       monitor and scoreboard, coverage, host
                                 sequences, frame check
``dv/win/chv_win_tests.svh``     tests and the model self-test
``dv/win/tb_win_top.sv``         clock, reset, ``chv_win_top``, output checks,
                                 test selection, watchdog, end of test
===============================  ==============================================

A test is selected with ``+TEST=<name>`` and seeded with ``+SEED=<n>``. Every
test runs under a watchdog of ``+TIMEOUT=<cycles>`` (6,000,000 by default),
and a hang is reported as an error. At its end a test waits for the stream
to end, takes any packet of a dead job that is still presented, and then
requires that no expected write, syndrome packet or commit packet is left,
that at least one commit packet was checked and that every committed window
was checked against the cycle bound. A passing run ends with
``TEST PASSED``. A failing run prints one ``ERROR`` line per finding (the
first 30), then ``TEST FAILED``, and exits through ``$fatal``. The test runner
fails any run whose log holds an error line, so a failed assertion of a
bound checker fails the run as well.

Every test but ``model_selftest`` starts with a register write and a read
presented in the first cycle after reset. The testbench checks in every cycle
that every ready and valid output and ``irq`` are low in reset and in cycle 0,
and that no ready, valid or ``irq`` output, and no payload while its valid is
high, is unknown.

The test list kind ``win`` runs this testbench and the kind ``winsys`` runs
the system testbench (see `System test`_). A line gives the kind, the
build, the test, the seed, the optional marker ``start=random`` and
plusargs, for example ``win small resets 1 start=random``. The marker starts
``chv_win_top`` from random two-state values, and without it the simulator
runs in four-state mode with no initial values. The marker is accepted for
``win`` lines only. The lines ``random 2`` of both builds and ``wm4``,
``start_refused`` and ``resets`` of the small build carry it.

Model
-----

The model class ``win_model`` is driven by the monitor once per cycle, in
the order in which the block sees the events of a cycle: an ``IRQ_STATUS``
clear performed in the cycle, then the round beat, the result beat, the
decoder write presented, the decoder write response, the syndrome beat and
the commit beat of the cycle, then the model's own clock (timeouts and the
end of the start check), and last any other register write performed in the
cycle, which takes effect in the next cycle.

From the settings, the map and the raw rounds it predicts the following.

* The start check, its code and map entry, and the refusal with ``BUSY``.
* The ring, bad rounds, dropped rounds, ``ROUNDS_IN``, t0 and the reference
  round.
* Window formation and the final window, the submit write (address and tag)
  and every syndrome packet, formed from the raw rounds as the manager
  interface specification gives them (section "Reference and detection
  events").
* The decision from the result header and length, the frame update and the
  boundary from the correction and the map, and every commit packet.
* The timeout abort in its cycle, the stop in each phase with its abort and
  wait, the held packets of dead jobs, and the zero beats that a packet sends
  once its job is dead.
* Every register value, the counters and ``IRQ_STATUS``, and the ``irq``
  level.

Where the specification leaves a cycle open, the model accepts either
outcome. The end of the start check is taken from the response of a setting
write that meets it and from the first round beat. A syndrome beat first
presented in the cycle after the job died may carry real or zero data, and a
later one must be zero. A stop that
meets the empty end packet of a reference-only stream accepts either that
packet or the stop packet first. Interrupt bits whose event can fall on any
beat of a packet (a dropped or bad round, a stale result) are masked in reads
and in the ``irq`` check until the event's cycle is past, and ``STATUS``,
``ROUNDS_IN``, ``ROUNDS_DONE`` and the counters are compared only while the
block is quiet.

The test ``model_selftest`` runs the model alone, with no block, against
packets worked out by hand from the specification.

Scoreboard
----------

The scoreboard checks the following.

* Every decoder write at the cycle it is first presented: address, data,
  AW and W presented together, ``WSTRB`` of ``0xF``, no response taken before
  both were taken.
* Every syndrome beat: data, tag, bit count and ``TLAST``, with zero beats
  accepted only once the job is dead.
* Every commit beat: both header beats and every update beat.
* Valid held and payload stable until the transfer on ``m_axil`` (AW and W),
  ``m_axis_synd``, ``m_axis_commit`` and the ``s_axil`` B and R channels.
* ``s_axis_res_tready`` in every cycle from cycle 2: high except in the one
  extra cycle owed for each set bit below N after the first in a correction
  beat.
* ``s_axis_round_tready`` never low where the specification has it high
  (idle and stopping, within a round, after the last round, and in the
  running state while a slot is free, with a margin of eight cycles after a
  decision).
* Every ``s_axil`` write performed in the cycle after the later of its
  address and data, unless a read waited beside it, and its response.
* Every ``s_axil`` read, against the model's value under the mask of the
  bits known in that cycle.
* ``irq`` in every cycle in which its value is known.

Two checks do not depend on the model's prediction of the packets.

The cycle bound of every window is measured from the ports. The span runs
from the later of the cycle after the previous commit packet's last beat
(or the reference load or the start check) and the cycle after the
``TLAST`` of the window's last real round, to the last beat of its commit
packet. The waiting cycles of the manager interface specification, section
"Cycle bound", are taken out: a valid output held low by its ready, a write
between its last AW or W transfer and its response, the wait for the result
after the window's own packet has ended, and the gaps within the result. The
limit is ``W * ceil(m / 64) + ceil(N / 64) + ceil(n / 64) + X + D + 40``, in
which X comes from the correction beats as they are taken and D counts the
beats of earlier windows' packets sent within the span. The least slack of
the run is printed. ``cycle_bound`` of ``chv_win_top_sva`` makes the same
check from the ports and the window's decision alone.

The final frame is compared with the injected errors. After a stream the
test reads the whole ``FRAME`` window through ``s_axil`` and compares it
with the XOR of the injected data errors of every round (of every round after
the reference round in reference mode). The truth comes from the stream
generator and the responder's answers, not from the model, so a fault that
the model shares with the block is still found wherever the responder
answers with true corrections.

Decoder responder
-----------------

The responder ``win_responder`` is the decoder's ``s_axil`` slave, syndrome
sink and result source. It answers ``JOB_SUBMIT`` and ``ABORT`` at
``DEC_BASE``, answers any other address with ``SLVERR``, answers an abort
with ``SLVERR`` one time in eight, takes the syndrome packet of each waiting
job and drains any other packet as stray. A result goes out only after its
submit's response unless the test asks for it earlier. A test can also have
a two-beat stale packet with an earlier tag and a chosen status follow a
window's result a set number of cycles after its last beat. The commit
packet sink can take one beat at a time, hold the last beat of a final
packet, and become ready from a chosen cycle.

The true correction is worked out from the injected errors of the window's
rounds, the data errors of failed windows folded into round 0 (from the frame
seen in the commit packets), and the round-0 events left over on the columns
of kind none. Correction beats carry random bits at and above N.

Each window takes the next mode from the test's list, or a mode drawn with
weights, or the default ``MODE_TRUE``.

=======================  ======================================================
Mode                     Answer
=======================  ======================================================
``MODE_TRUE``            status success and the true correction
``MODE_RANDOM``          status 0, 1 or 2 and a random correction
``MODE_INVALID``         status invalid and the true correction
``MODE_ABORTED``         status aborted and the true correction
``MODE_NO_CORR``         status 0, 1 or 2 with no correction
``MODE_REJECTED``        status rejected at once on submit, before the syndrome
                         packet is taken
``MODE_REJECTED_LATE``   status rejected after the syndrome packet
``MODE_SHORT``           a correction one or two beats short
``MODE_LONG``            one or two beats too many
``MODE_BAD_STATUS``      status 4 to 15
``MODE_TLAST0``          ``TLAST`` on header beat 0
``MODE_STALE_TAG``       a result with the previous tag, then the true result
``MODE_FOREIGN_TAG``     a result with another tag, then the true result
``MODE_LATE``            no answer until the abort, then an aborted header with
                         no correction
``MODE_NONE``            no answer at all, not even after an abort
``MODE_SUBMIT_ERROR``    ``SLVERR`` or ``DECERR`` on the submit
=======================  ======================================================

Stimulus
--------

A random stream (``win_stream``) draws m, n, W, C, the reference mode, the
number of rounds (1 to 200), data and measurement error rates of 0 to 40 per
thousand, a rate of bad rounds and up to three padding columns. Every qubit
touches one to three random checks. The columns of the window matrix
convention are shuffled into the host's numbering and cut to
``WIN_VARS_MAX``, and the map is written to match, with random bits in the
fields it ignores. The last round has no measurement error, so the final
frame can be judged. A bad round is sent short or long, the last beat of a
round carries random bits above m and beats other than the last carry a
random ``TUSER``. Settings are written with random bits above their fields.

The knobs of the test set random gaps between beats and rounds, the ready
rates of the syndrome, commit and decoder ports, the decoder's response
delay, the result delay and the gaps within a result. ``RESULT_TIMEOUT`` is
``4 + (N + W m) / 64`` units unless the test sets it.

Coverage
--------

The scoreboard samples ``window_cg`` at every commit packet, ``stream_cg`` at
every stream's settings, ``event_cg`` at every stop request in the running
state and every known read of ``START_ERROR`` and ``offset_cg`` at a result
header of the window's job within one cycle of a stop's cycle p. The responder
samples ``mode_cg`` at every submit.

===========  ===============  ================================================
Group        Cover point      Bins
===========  ===============  ================================================
window_cg    ``cause_cp``     ``cause[]``, each failure cause 0 to 5
window_cg    ``final_cp``     final flag 0 and 1
window_cg    ``bad_cp``       bad-round flag 0 and 1
window_cg    ``stop_cp``      stop flag 0 and 1
window_cg    ``count_cp``     C' ``zero``, ``one``, ``mid`` (2 to
                              ``W_MAX - 1``), ``max``
window_cg    ``short_cp``     final windows that are not stops: ``below_w``
                              (C' below W only), ``below_both`` (below C and
                              W)
window_cg    ``cause_final``  cross of ``cause_cp`` and ``final_cp``
offset_cg    ``offset_cp``    header ``early`` (cycle p - 1), ``same`` (cycle
                              p), ``late`` (cycle p + 1)
stream_cg    ``m_cp``         ``one``, ``beat`` (2 to 64), ``multi`` (65 to
                              ``M_ROUND_MAX - 1``), ``max``
stream_cg    ``w_cp``         ``one``, ``mid``, ``max``
stream_cg    ``c_cp``         ``one``, ``mid``, ``max``
stream_cg    ``ref_cp``       reference mode 0 and 1
event_cg     ``start_cp``     ``code[]``, each start code 0 to 12
event_cg     ``stop_cp``      the window's phase at the stop: ``waiting``,
                              ``submit``, ``job``, ``result``, ``timeout``,
                              ``commit``
mode_cg      ``mode_cp``      ``mode[]``, each answer mode
===========  ===============  ================================================

Every run prints the coverage of each group and a ``bins hit`` line with the
bins it reached by name, so that runs can be merged. No coverage figure is
required yet. The tests that aim at a point count it and fail when it is
missed (see `Tests`_).

Bound checkers
--------------

``dv/sva/chv_win_sva.f`` binds one checker to every unit and one to
``chv_win_top``, and is part of both testbenches. The register front end
``chv_axil_slave`` inside ``chv_win_regs`` carries its shared checker under
the instance name ``u_win_axil_sva``. Every unit checker is disabled in
reset and looks at the unit's ports and internal registers. The top-level
checker looks at the block's ports and a few wires between units, and checks
rules that span several units.

``chv_win_regs_sva`` (per unit):

=============================  ================================================
Property                       Checks
=============================  ================================================
``quiet_after_reset``          ``s_axil`` ready and valid outputs low in the
                               cycle after reset
``bvalid_holds``               B held with its response until taken
``rvalid_holds``               R held with its data until taken
``setting_refused_when_busy``  a setting write outside the idle state gets an
                               error
``map_refused_when_busy``      a map write outside the idle state gets an error
``settings_held_when_busy``    every setting stable outside the idle state
``map_port_while_idle``        the registers use the map port only while idle
``map_write_while_idle``       no map write while the check runs
``check_from_idle``            the start check runs only from idle
``start_after_check``          a stream starts only at the end of a check that
                               found no fault
``start_outcome``              the check ends with the code it found
``busy_start_refused``         a start outside idle is refused with ``BUSY``
``check_duration``             the check stays within ``ceil(N / 2) + 8``
                               cycles
``check_ends``                 the check is decided at that limit
``stop_after_write``           ``stop_req`` exactly in the cycle after a
                               ``STOP`` write performed while running, as
                               its response rises
``irq_registered``             ``irq`` is the registered OR of the enabled
                               flags
``commit_sets_bits``           a commit packet's last beat sets ``COMMIT``, and
                               ``FAILED`` and ``END`` by its flags
``events_set_bits``            refusal, bad round, stale result, dropped round
                               and start set their bits
``rounds_counted``             round, bad, dropped and stale counters count in
                               the cycle after their event
``commits_counted``            window, failed and timeout counters count one
                               cycle after the last beat
``counters_cleared``           ``CNT_CLEAR`` clears every counter
``covers_map_fault``           a start refused with a map code
``covers_busy``                a start refused with ``BUSY``
``covers_unmapped_read``       a read of an unmapped offset
=============================  ================================================

``chv_win_intake_sva`` (per unit):

==============================  ===============================================
Property                        Checks
==============================  ===============================================
``ready_low_out_of_reset``      ``s_axis_round_tready`` low in the cycle after
                                reset
``source_holds_payload``        the round source holds its beat until it is
                                taken
``ready_low_while_checking``    ready low while the start check runs
``ready_within_packet``         ready high within a round
``ready_at_first_beat``         ready low at a first beat only with all 64
                                slots in use
``slots_never_above_ring``      slots in use never above 64
``done_follows_in``             at most one round arriving
``all_done_after_last``         every round done once the last round is in
``in_counts_first_beats``       ``rounds_in`` counts first beats taken into the
                                ring
``done_counts_written_rounds``  ``rounds_done`` counts rounds written
``start_clears_counters``       a start clears the round counters and the last-
                                round flag
``no_round_after_last``         no round taken after the last round
``last_flag_from_tlast_beat``   the last-round flag only from ``TUSER`` on a
                                ``TLAST`` beat written to the ring
``written_after_round_tlast``   ``round_written`` the cycle after a ring
                                round's ``TLAST``
``dropped_after_drain_tlast``   ``round_dropped`` the cycle after a drained
                                packet's ``TLAST``
``bad_by_beat_count``           a round is bad exactly when its length is wrong
``bad_flag_of_slot``            the slot's bad flag equals the round's
``write_of_round_beat``         a ring write for each beat within the round
``write_address``               the ring word of the beat
``write_slot_of_newest_round``  writes go to slot ``rounds_in - 1`` mod 64
``write_to_free_slot``          no write to a slot in use
``covers_full_ring``            a first beat held by a full ring
``covers_short_round``          a short bad round
``covers_long_round``           a long bad round
``covers_dropped_round``        a dropped round
==============================  ===============================================

``chv_win_seq_sva`` (per unit):

=================================  ============================================
Property                           Checks
=================================  ============================================
``start_only_when_idle``           a stream starts only from idle
``start_runs``                     a start enters running with t0 at 0
``stop_enters_stopping``           stopping starts exactly when ``stop_req``
                                   meets the running state, and holds
``submit_when_no_window``          a submit only with no window open, no job
                                   and the submit unit free
``request_when_ready``             a write request only when the submit unit is
                                   free
``tag_is_counter``                 the submit carries the window counter
``next_tag_is_counter``            ``next_tag`` is the window counter
``job_tag_follows_submit``         the job tag is the last window's
``window_packet_tag``              a window's commit carries its tag
``decision_moves_t0``              t0 moves by C' at each decision
``header_carries_t0``              the commit header carries t0
``t0_held``                        t0 changes only at a decision or the
                                   reference round
``reference_round_once``           the reference load only at t0 of 1 in
                                   reference mode
``reference_round_freed``          in reference mode t0 leaves 0 once a round
                                   is done
``committed_count``                C' is C in a window that is not final
``final_count``                    C' is L - t0 in the final window
``header_only_count``              a header-only packet has C' 0, the final
                                   flag, status 15, tag 0, no correction
``failure_not_corrected``          a failed window commits no correction
``live_only_for_job``              ``job_live`` only for an open window's job
``dead_in_stop_cycle``             the job is not live in cycle p
``dead_in_timeout_cycle``          the job is not live in the timeout cycle
``header_for_live_job``            a result header only for a live job
``timeout_at_limit``               a timeout exactly 256 T cycles after the
                                   submit's response
``timeout_not_missed``             no job passes that limit without a timeout
``timeout_aborts``                 a timeout writes ``ABORT``
``stop_without_job_ends_at_once``  a stop with no job sends the stop packet at
                                   once
``stop_wait_bounded``              the stop's wait stays within 256 T cycles
``stop_wait_ends``                 the wait ends at 256 T cycles
``stale_ends_stop_wait``           a stale result of the job ends the wait
``stop_abort_follows``             a stop with a job and no header writes
                                   ``ABORT``
``packet_when_ready``              a packet starts only when the build is ready
``dead_from_death_cycle``          ``job_dead`` from the header, timeout or
                                   stop cycle
``dead_stays``                     ``job_dead`` stays until the next packet
``waiting_bounded``                at most three tags parked
``no_window_while_four_wait``      no window formed while four packets wait
``dead_at_decision``               the job is dead at its decision
``covers_timeout``                 a timeout
``covers_stop_during_job``         a stop with a job outstanding
``covers_stop_stale``              a stale result during the stop's wait
``covers_submit_error``            a submit error
=================================  ============================================

``chv_win_submit_sva`` (per unit):

=============================  ================================================
Property                       Checks
=============================  ================================================
``quiet_after_reset``          ``m_axil`` valid and ready outputs low after
                               reset
``aw_held``                    AW held with its address until taken
``w_held``                     W held with its data until taken
``full_strobe``                ``WSTRB`` is ``0xF``
``address_and_data_together``  AW and W valid rise together
``valid_only_when_owed``       AW and W valid only while owed
``one_write_at_a_time``        a request only with no response owed
``response_after_both``        ``BREADY`` only after both AW and W
``write_fields``               address and data of the request
``done_after_response``        ``sub_done`` the cycle after the response
``okay_outcome``               ``sub_okay`` exactly for an ``OKAY`` response
``okay_with_done``             ``sub_okay`` only with ``sub_done``
``ready_when_free``            ``sub_ready`` exactly when no response is owed
``covers_abort``               an abort write
``covers_error``               an error response
``covers_split``               AW taken before W
=============================  ================================================

``chv_win_build_sva`` (per unit):

==================================  ===========================================
Property                            Checks
==================================  ===========================================
``bits_of_live_packet``             a live packet's bit count is W m
``start_when_ready``                a start only when ready, or a reference
                                    load beside a dead packet
``busy_after_start``                not ready after a start
``busy_is_packet``                  ``build_busy`` is a packet in progress
``ready_when_idle``                 ready with no packet and no load
``not_ready_in_packet``             not ready within a packet
``done_ends_packet``                ``build_done`` after the last beat's
                                    transfer
``done_of_reference_load``          a load moves and captures every word of
                                    round 0
``load_done_once``                  one ``build_done`` per load
``valid_held``                      a syndrome beat held until taken
``valid_only_for_packet``           valid only within a packet
``user_of_packet``                  ``TUSER`` carries the tag and bit count
``last_on_last_beat``               ``TLAST`` on the last beat only
``no_beat_past_last``               no beat past the packet's length
``pad_bits_zero``                   bits at and above W m are zero
``dead_beats_zero``                 a beat presented after the job died is zero
``no_read_when_idle``               no ring read while ready
``no_read_after_dead``              no ring read once the job is dead
``read_of_real_round``              reads only of real rounds and words within
                                    m
``no_read_of_bad_slot``             no read of a bad slot
``reads_in_order``                  reads in round and word order
``all_reads_of_live_packet``        a live packet reads every good word
``capture_of_capture_round``        the boundary is captured only from round C'
                                    - 1
``capture_of_whole_round``          every word of that round is captured
``moves_of_live_packet``            every word of every round is moved
``capture_written_next``            a capture is written in the next cycle
``boundary_held``                   the boundary changes only by capture,
                                    toggle or start
``toggle_flips_one_bit``            a toggle flips exactly its bit
``covers_held_beat``                a live beat held by the decoder
``covers_dead_packet``              a dead packet ended
``covers_load_beside_dead_packet``  a reference load beside a dead packet
``covers_bad_slot_skipped``         a live packet that skipped a bad slot
==================================  ===========================================

``chv_win_scatter_sva`` (per unit):

=======================  ======================================================
Property                 Checks
=======================  ======================================================
``quiet_after_reset``    ``s_axis_res_tready`` low after reset
``ready_rule``           ready exactly when at most one set bit is left
``header_for_live_job``  ``res_header`` the cycle after a matching first beat
``accept_is_match``      ``header_accept`` exactly for a matching first beat
``no_match_when_dead``   a header only for a live job
``beat_held``            a correction beat enters the walk masked to N
``walk_clears_lowest``   each cycle clears the lowest set bit
``one_read_per_bit``     one map read for each set bit
``read_address``         the map word of the lowest set bit
``update_decode``        a frame update toggle from a data entry of round below
                         C'
``boundary_decode``      a boundary toggle from a measurement entry of round C'
                         - 1
``outcome_cause_rule``   the cause in the order of the decision table
``outcome_after_walk``   the outcome after the last toggle
``outcome_status``       the status of the matching header with the
                         outcome
``outcome_once``         one outcome per result
``stale_at_last_beat``   a stale packet reported at its last beat
``stale_tag``            with its first beat's tag
``covers_long_result``   a result with too many beats
``covers_short_result``  a result cut short
``covers_many_bits``     more than three set bits waiting in a beat
``covers_boundary``      a boundary toggle
=======================  ======================================================

``chv_win_commit_sva`` (per unit):

================================  =============================================
Property                          Checks
================================  =============================================
``request_between_packets``       a commit request only between packets
``valid_held``                    a commit beat held until taken
``valid_only_in_packet``          valid only within a packet
``first_beat_follows_request``    the first beat in the cycle after the request
``last_on_last_beat``             ``TLAST`` on the last beat only
``header0_fields``                header beat 0 from the request's fields
``header1_fields``                header beat 1 from the request's fields
``update_beat``                   update beats from the update register
``update_matches_toggles``        the update register is the XOR of the toggles
``update_cleared_after_packet``   the update register is cleared after the last
                                  beat
``no_commit_before_clear``        no toggle or correction in that cycle
``frame_takes_update``            a corrected window XORs the update into the
                                  frame
``frame_held``                    the frame changes only then or at a start
``reference_takes_boundary``      the reference takes the boundary
``reference_held``                the reference changes only then or at a start
``start_clears_state``            a start clears frame, update and reference
``frame_word_select``             the frame word read by the host
``done_with_last_beat``           ``cmt_done`` exactly with the last beat
``done_flags``                    the failed and final flags with it
``flags_with_done``               those flags only with ``cmt_done``
``covers_corrected_window``       a corrected window
``covers_failed_window``          a failed window
``covers_header_only``            a header-only packet
``covers_held_beat``              a commit beat held
================================  =============================================

``chv_win_top_sva`` (top level):

=============================  ================================================
Property                       Checks
=============================  ================================================
``quiet_after_reset``          every valid and ready output of the streams and
                               ``m_axil`` low after reset
``aw_held``                    AW held with its address until taken
``w_held``                     W held with its data until taken
``address_and_data_together``  AW and W valid rise together
``one_write_at_a_time``        no new write before the last one's response
``no_response_unasked``        ``BREADY`` only after both AW and W
``one_window_at_a_time``       no submit while a window is open
``submit_tag``                 submits carry consecutive tags
``abort_tag``                  an abort carries the open window's tag
``synd_in_window_order``       one packet per ``OKAY`` submit, in window order
``synd_owed_bounded``          at most four packets owed
``commit_tag``                 the commit header carries the window's tag, 0
                               for a header-only packet
``abort_not_early``            an abort while running is presented in cycle s +
                               256 T + 2 exactly, s being the submit's
                               response, and only with no header taken
``abort_not_late``             a job with no header by s + 256 T presents its
                               abort two cycles later
``no_submit_after_stop``       no submit from a stop to the next start
``load_before_slot_reuse``     the reference load reads slot 0 before it is
                               written again
``load_in_time``               the reference is loaded within ``ceil(m / 64) +
                               8`` cycles
``round_arrival``              ``rounds_done`` moves only after a round's
                               ``TLAST``
``cycle_bound``                the manager's cycles of every window within the
                               bound
``covers_bound_checked``       a window checked against the bound
``covers_held_packet``         a window whose span held an earlier packet
``covers_timeout_abort``       a timeout abort while running
=============================  ================================================

Tests
-----

Every test runs in both builds.

=======================  ======================================================
Test                     Contents and aim
=======================  ======================================================
``model_selftest``       the model alone against hand-worked packets: a
                         two-window stream of m 3, n 4, W 2, C 1, N 6, a
                         reference-mode stream with a long round and a submit
                         error, a timeout whose late result is stale, and the
                         counters and ``IRQ_STATUS`` after them
``smoke``                one clean stream with true corrections, frame against
                         the injected errors
``truth``                six clean streams with data error rates of 10 to 40
                         per thousand under random backpressure, frame against
                         the injected errors
``random``               eight random streams with every answer mode drawn by
                         weight, random backpressure and gaps, interrupt clears
                         and register reads throughout, and about one stream in
                         six reset and one in four of the others stopped at a
                         random point. ``random_regress`` is the same test on
                         seeds that found faults in the design or the checkers
``wm1``                  window 0 rejected by the decoder before its packet is
                         taken, so the packet stays presented until a later
                         submit, with the commit sink held until the ring is
                         full, then more windows, a stop and a new stream. The
                         full ring and a stray packet at the decoder are
                         required
``wm2``                  a data error in round 1 and a window that fails in
                         each of nine ways (no answer, late rejection, no
                         correction, short, submit error, late answer, long,
                         bad status, ``TLAST`` on beat 0), frame against the
                         injected errors through the folding into the next
                         window
``wm3``                  measurement errors at the first round and at commit
                         boundaries with W 4 and C 2, in both reference modes,
                         frame against the injected errors
``wm4``                  resets with a syndrome, a result and a round packet in
                         flight, each followed by a checked stream, then a
                         decoder that never answers, so windows time out while
                         rounds arrive, and a stop with a job outstanding. Two
                         timeouts are required
``wm5``                  m of 65, 129, ``M_ROUND_MAX - 63`` and
                         ``M_ROUND_MAX``, and a last stream with n at
                         ``N_FRAME_MAX`` and the most window variables, every
                         window against the cycle bound
``bad_rounds``           short and long rounds at round 0, C - 1, C, two in a
                         row and the last round
``final_window``         final windows with C' below C and below W, and a
                         reference-mode stream of one round. A final window
                         below both is required
``rounds_outside``       rounds before the start and after the last round,
                         which must be drained
``start_refused``        a start with nothing written, each start code from
                         ``M_RANGE`` to ``MAP_INDEX`` in turn
                         (``MAP_NOT_LOADED`` after a reset), ``START_ERROR``
                         read after each, a stop during the check and a second
                         start while running
``all_zero``             a stream with no error, whose frame must stay zero
``stop_phases``          a stop while waiting for rounds, during the submit,
                         with a job outstanding, while the result is taken,
                         while the commit packet is held, with a result about
                         to be sent and while the timeout's abort is in flight.
                         A stop in each of the phases of ``stop_cp`` is
                         required
``stop_result``          a stop and a result header released 0 to 4 cycles
                         after the ``STOP`` write, repeated until a header
                         falls in cycle p, which is required
``writes_running``       settings and map writes while running, which must get
                         ``SLVERR`` and change nothing
``resets``               resets while idle and at random points of four
                         streams, the last restarted after one map write only,
                         since the map keeps its contents, frame against the
                         injected errors
``registers``            every kind of offset read and written, unmapped
                         offsets and the ends of the windows, unaligned
                         addresses, a read and a write waiting together (the
                         read sees the old value) and writes to read-only
                         registers, then a stream
``early_result``         a rejected job's result that arrives before the
                         submit's response and is stale, so the window times
                         out, and the same followed by a stop whose abort waits
                         the full time. The stale result and the timeout are
                         required
``stop_final``           a stop while the final window's commit packet is held,
                         in the cycle after the ``TLAST`` of a reference round
                         that is the only round, and while that stream's empty
                         end packet is held
``stop_at_final``        a STOP performed in each cycle from four before to two
                         after a change of state, one stream each: the last
                         beat of a final window's commit packet, held by the
                         sink and taken in cycle R, the same for the empty end
                         packet of a reference-only stream, and the first
                         running cycle, in which a round offered during the
                         start check is first taken. A stop packet is required
                         exactly when the state was running both in the write's
                         cycle and in the next, and so are the ``OKAY``
                         response, the idle state after the stream and every
                         offset
``stale_behind_result``  a two-beat packet with the tag of an earlier window
                         whose first beat is taken 0 to 4 cycles after the last
                         beat of a window's result, with status 0 to 3 or 4 to
                         15 and either correction flag, behind results of
                         success, invalid, aborted, late rejection, no
                         correction and bad status, the frame read after each
                         stream. Every status at every gap is required
=======================  ======================================================

System test
-----------

The system testbench ``tb_win_sys`` connects ``chv_win_top`` to ``chv_top``
under one reset, ``m_axis_synd`` to the decoder's ``s_axis``, its
``s_axis_res`` to the decoder's ``m_axis`` and ``m_axil`` to the decoder's
``s_axil``. The host loads the decoder's table, priors and job settings
through a multiplexer on the decoder's register port, which then passes to
the manager. The file list ``dv/winsys/tb_win_sys.f`` holds both testbenches'
classes and every bound checker of both blocks, and the decoder's and the
manager's RTL lists are placed in front of it.

===================================  ==========================================
File                                 Contents
===================================  ==========================================
``dv/winsys/chv_winsys_if.sv``       owner select of the decoder's register
                                     port
``dv/winsys/chv_winsys_pkg.sv``      case reader, job tracker, bench
``dv/winsys/tb_win_sys.sv``          clock, reset, both blocks, test selection,
                                     watchdog, end of test
``dv/py/windows.py``                 window matrix in the manager's convention,
                                     host numbering and map, phenomenological
                                     streams, logical failure, NumPy min-sum
                                     and perfect decoders
``dv/py/win_ref.py``                 the manager's stream rules in NumPy
``dv/py/win_cases.py``               case generator
===================================  ==========================================

Every ``winsys`` line runs streams of one case, named by ``+CASE``, at one
error rate (``+LABEL``), in one reference mode (``+MODE``), with search off
or on (``+SEARCH``, depth 2, K 8, budget 8, 4 trial iterations) and one round
every ``+PERIOD`` cycles (400 by default). The large build runs 8 streams per
line and the small build 16. The ``stream_hgp_w2_long_fast`` lines send a
round every 8 cycles, faster than the windows are decoded, to fill the ring
and hold the readout back. The watchdog is 20,000,000 cycles. The
``RESULT_TIMEOUT`` is set to twice the decoder's cycle bound of one job, so
that a window times out only when the decoder overruns its own bound.

The case generator ``dv/py/win_cases.py`` writes one folder per case under
``dv/tests/cases``, all with C 1, 20 iterations and a normalization of 0.75.
Each stream adds data errors at rate p in every round and measurement flips
at rate q = p in every round but the last.

====================  =========  ==  ======  =======  ==================
Case                  Code       W   Rounds  Streams  Error rates
====================  =========  ==  ======  =======  ==================
``win_bb72_w2``       bb72       2   30      16       0.005, 0.010
``win_bb72_w3``       bb72       3   30      16       0.005, 0.010
``win_hgp_w2``        hgp_rep10  2   30      16       0.002, 0.005
``win_hgp_w3``        hgp_rep10  3   30      16       0.002, 0.005
``win_hgp_w2_long``   hgp_rep10  2   150     4        0.002
====================  =========  ==  ======  =======  ==================

======================  =======================================================
Case file               Contents
======================  =======================================================
``code.txt``            the Z checks and Z logicals of the code
``table_l16.txt``,      the decoder's window table of each build
``table_l64.txt``
``manager_l16.txt``,    m, n, W, C, N, iterations and normalization, the map
``manager_l64.txt``     of the build's numbering and the priors of each rate
``streams_<rate>.txt``  per stream the raw rounds, the true frame of both
                        reference modes and the Python reference's failure flag
                        of each build and mode
======================  =======================================================

The manager's side is checked by the same model and scoreboard as in
``tb_win_top``, including the cycle bound of every window, and the decoder's
side by the decoder testbench's model and scoreboard, which check every
result that the manager's jobs produce together with the decoder's port
assertions. After each stream the frame is read through ``FRAME`` and must
equal the model's frame.

The final frame is then judged against the true cumulative data error of the
stream. It fails when the residual has a nonzero Z syndrome or an odd overlap
with a Z logical. The Python reference runs the same streams through
``win_ref.run_streams`` (the stream rules on their own) with the
floating-point layered min-sum of ``dv/py/minsum.py`` on the same table rows,
with priors from the error rate, and its failure flags are stored in the
streams file. A line ends by printing the logical error rate of the final
frames, the reference's rate on the same streams and the number of frames
equal to the true error. The two rates are reported side by side with no
target, and a difference is printed but is not an error.

Python tests
------------

``dv/py/test_windows.py`` runs as the ``py`` line ``test_windows.py`` of the
test list, for both codes where a code is a parameter, with the seed taken
from ``CHV_SEED``.

===================================  ==========================================
Test                                 Checks
===================================  ==========================================
``test_css_condition``               the X and Z checks commute, and the Z
                                     logicals commute with the X checks
``test_window_convention``           every column of W = 1, 2 and 3 against the
                                     window matrix convention, and the column
                                     counts
``test_map_inverts_numbering``       the map of each build is the inverse of
                                     the host numbering, unused indices of kind
                                     none
``test_bank_rules``                  each build's rows keep the check and lane
                                     limits and distinct banks, and hold every
                                     check once
``test_stream_rounds``               raw rounds are the syndrome of the
                                     cumulative error plus the flips, with no
                                     flip in the last round
``test_perfect_decoder_frame``       with true corrections the reference's
                                     final frame equals the truth for (W, C) of
                                     (2, 1), (3, 1) and (3, 2), in both modes
``test_failed_window_folds``         failed windows commit nothing, and the
                                     frame misses exactly their rounds' data
                                     errors
``test_schedule``                    window starts, C' and the final flag of
                                     short streams
``test_bad_round_repeats_previous``  a bad round repeats the previous raw round
                                     in the events
``test_minsum_quiet_stream``         an error-free stream leaves the frame zero
===================================  ==========================================

Mutants
-------

Rows m47 to m62 of the mutant table ``dv/mutants/table.tsv`` belong to the
manager. Each is one changed RTL line, a deliberate test bug that is applied
only to a copy of ``rtl/``. The rows were drawn by ``dv/mutants/draw.py
--draw win`` on commit ``024ab7e`` with a seed of their own, 8 on control
lines and 8 on datapath lines, from every ``rtl/chv_win_*.v`` except
``chv_win_top.v``. No line of ``chv_win_intake``, ``chv_win_submit`` or
``chv_win_commit`` was drawn. Every row must be caught by a test of kind
``win`` in the small build. The rows run with the other rows in ``make
mutants``, and ``MUTANTS="m47 m48"`` selects rows.

``make mutants`` on commit ``04ede18`` gave the following results. The tests
named in the table passed on the unchanged copy.

=====  =================  ==========  ==========  =====================  ============
Row    Unit               Class       Operator    Test                   Result
=====  =================  ==========  ==========  =====================  ============
m47    ``win_build``      datapath    cond        ``random 1``           killed
m48    ``win_build``      control     const       ``random 1``           killed
m49    ``win_build``      control     const       ``resets 1``           equivalent
m50    ``win_regs``       datapath    const       ``registers 1``        killed
m51    ``win_regs``       datapath    const       ``start_refused 1``    killed
m52    ``win_regs``       datapath    lor         ``start_refused 1``    killed
m53    ``win_regs``       control     const       ``start_refused 1``    killed
m54    ``win_regs``       control     cond        ``start_refused 1``    killed
m55    ``win_regs``       control     cond        ``start_refused 1``    killed
m56    ``win_scatter``    datapath    and         ``random 1``           killed
m57    ``win_scatter``    control     const       ``random 1``           killed
m58    ``win_scatter``    datapath    const       ``random 1``           killed
m59    ``win_seq``        control     const       ``random 1``           killed
m60    ``win_seq``        datapath    const       ``resets 1``           equivalent
m61    ``win_seq``        datapath    const       ``random 1``           killed
m62    ``win_seq``        control     cond        ``random 1``           killed
=====  =================  ==========  ==========  =====================  ============

A bound checker killed twelve rows, and a testbench error killed m50 (a
register read after the reset) and m57 (a stream that did not end).

m49 and m60 change reset values and pass all 27 ``win`` lines of the small
build with the fault in place (run on commit ``04ede18``). Both are proved
equivalent by miters, as the Chivilcoy-BP verification plan describes in its
section "Proofs of equivalence":

* m49 sets the packer's last-beat flag ``last_in_reg`` of ``chv_win_build``
  in reset. The flag is read only through ``beat_ready`` while a packet is
  open, and a packet opens only at a packet start, which clears the flag. A
  miter of every output of ``chv_win_build`` proves the row.
* m60 sets the build's tag ``build_tag_reg`` of ``chv_win_seq`` to all ones
  in reset. The tag goes only to ``chv_win_build``, which loads it at a
  packet start under ``build_start``, and every build start loads the tag
  register. One step compares ``build_tag`` of ``chv_win_seq`` only under
  ``build_start``. The other proves that two faultless copies of
  ``chv_win_build`` whose ``build_tag`` differs outside ``build_start`` give
  the same outputs.

No manager row is waived.

Not covered
-----------

Formal proofs of the manager and line and branch coverage of its RTL are to
come. Until then its verification rests on the simulation tests, the bound
checkers, the mutants and the system test, and the covergroups are reported
but not required.

``STATUS``, ``ROUNDS_IN``, ``ROUNDS_DONE`` and the counters are compared only
while the block is quiet, a frame read during a result or a commit is not
compared, and an interrupt bit whose event cycle is open is masked until
that cycle is past. No test resets one block while
the other runs on, the case of the manager interface specification, section
"Clock and reset": the system test never resets, and the responder of the
manager testbench drops its jobs at every reset.
