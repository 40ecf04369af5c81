Design review
=============

Each row is a case that made the plan or the design fail, with its
severity, the fix that the design carries (or why there is none) and the
tests or runs that exercise it. The R rows were found by working concrete
cases through the plan before any RTL was written, the S rows in a second
reading of the plan and the requirements, and the T rows in a reading of a
tracking redesign (T6 and T7 after that redesign was built). The F rows are
faults of the built design, F1 to F11 found with cases from outside the
project and F12 to F17 in a reading of the tracking RTL. Test
names are those of the top-level test list (``make test``) unless a make
target is named.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 30 17

   * - Id
     - Failing case
     - Severity
     - Fix
     - Exercised by
   * - R1
     - Latency measured at one sampling phase: with 0.35 UI eyes only about a
       quarter of the lanes match, so the step fails, and the median can land a
       beat off.
     - high
     - The candidate sweep repeats at eight read-code phases 1/8 UI apart. A
       lane arrives at the first (phase, candidate) that matches two reads, and
       the alignment maximises the lanes whose estimated centres fall inside
       the code range, then the smallest margin.
     - ``latency``
   * - R2
     - A window that closes early leaves some groups at the old position while
       traffic for the new one runs.
     - high
     - Traffic starts only when no code of the step is pending. The sequencer
       asks for further windows until nothing is dirty.
     - ``early_close``
   * - R3
     - Timeout or abort while a window is pending never reports, because the
       exit needs the command port and the restore needs a window.
     - high
     - The timeout is reported when the bound expires. Cleanup withdraws the
       request, leaves the restore as a pending update and has its own bound.
     - ``grant_timeout``, ``abort_pending``, ``stuck_cleanup``,
       ``timeout_vref``, ``abort_write``, ``abort_table`` to
       ``abort_write_eye``, ``abort_early``, ``abort_middle``,
       ``abort_exit``, ``abort_settle``, ``abort_settle_traffic``,
       ``abort_track``, ``stop_precharge``, ``settle_stop_reads``,
       ``abort_exit_range``, ``stop_probe_table`` to ``stop_probe_settle``,
       ``exit_range_probe``
   * - R4
     - A reset of the block alone mid-pass leaves a row open and the DRAM in a
       training mode, so the next program times out.
     - high
     - Every program starts with a clean-up table step. Reset is specified as
       applied only while the codes are not in use.
     - ``reset_mid_sweep``
   * - R5
     - Tracking drift carries a code past the end of its range.
     - high
     - Shadow writes beyond the range are clamped and flagged with an
       interrupt.
     - ``track_clamp``
   * - R6
     - Fine leveling takes the falling CK edge's noise for the rising edge.
     - high
     - A rising edge counts only with a programmed number of stable 0
       positions before it and stable 1 positions after it, nearest the coarse
       centre.
     - ``level_flyby``, ``level_no_feedback``, ``level_stable_min``
   * - R7
     - Gate beat search at one fixed phase sits on the DQS edges.
     - high
     - The beat search runs at two phases half a UI apart and keeps the one
       that matches cleanly.
     - ``gate_phase``, ``gate_glitch``
   * - R8
     - The first Vref point of an ascending list kills lanes that open only at
       later points.
     - medium
     - The nominal point is swept in full first and the other points are
       visited walking outward from it.
     - ``vref_ascending``, ``vref_closed_nominal``
   * - R9
     - Tracking has no headroom, so a lag at hand-off or in a window is never
       recovered.
     - high
     - A settle step refines the read codes of all ranks together from edge
       votes just before hand-off. The read loop keeps a drift rate per lane
       and the write loop one per group, and both write targets extrapolated
       ``TRK_PRED.LEAD`` clocks ahead, so a code moves by the full two steps
       in each window instead of lagging.
     - ``track_target``, ``track_target_low_jitter``, ``track_settle``,
       ``track_stop``, ``settle_offset``, ``settle_no_drift``,
       ``track_restart_drain``
   * - R10
     - A pending window request blocks the oscillator reads, so write tracking
       starves.
     - high
     - The controller accepts injected commands until it starts to drain, and
       the oscillator job runs on its own period.
     - ``track_target`` (checks the age of the count used at each window),
       ``track_osc_bound``
   * - R11
     - Largest-error-first as a 40-way compare tree misses the clock.
     - medium
     - Saturated error classes in registers and a masked priority encoder,
       one pick per cycle.
     - ``make synth`` (floorplan stage, paths from ``phyupd_ack`` reported)
   * - R12
     - The training budget closes only with a bound on grant delay.
     - medium
     - The controller model delays grants by up to 64 clocks and the full
       training run prints its clock count.
     - ``budget``
   * - S1
     - The read steps expect PRBS15, which a DDR5 read training pattern cannot
       produce, so no real module trains.
     - high
     - Read-pattern steps replay the DDR5 pattern: two 8-bit LFSRs
       (``x^8+x^6+x^5+x^4+1``) with firmware seeds, per-lane LFSR selection and
       inversion. PRBS15 is kept for write data only.
     - ``latency``, ``read_eye`` (the DRAM model sends the DDR5 pattern)
   * - S2
     - Write drift between a rank's write eye and hand-off is never removed,
       and a check of drift since hand-off hides it.
     - high
     - The oscillator baseline is taken at the end of each rank's write eye,
       settle corrects the write codes from it, and write tracking error is
       measured against the channel's true write centre.
     - ``track_settle_write``, ``track_target``
   * - S3
     - A lane closed at the nominal Vref but open at other points is marked
       failed and never centred.
     - medium
     - At every later point a lane without an eye scans the code range a
       quarter UI at a time during the positions that the point already runs,
       then walks out to its edges. It joins its group's Vref choice where it
       and every live lane of the group are open, and it is failed only after
       the last point.
     - ``vref_closed_nominal``, ``budget``, eye unit testbench
   * - S4
     - A pending request stalls the oscillator command for a whole grant
       period, and the stalled command is still presented when the
       acknowledge rises.
     - high
     - The controller accepts injected commands until it starts to drain. A
       presented command stays presented through the window, and the checker
       forbids acceptance, not presentation, while the acknowledge is high.
     - bound checker in every test
   * - S5
     - A timeout caused by a stuck command port is never reported.
     - high
     - The timeout is reported at the register bound, before cleanup. Cleanup
       has its own bound, after which the block reports stuck, keeps the
       stalled command presented and refuses a new program.
     - ``stuck_cleanup``
   * - S6
     - A DDR5 DRAM drives no preamble between back-to-back reads, so the gate
       step sees a preamble on its first read only and fails.
     - high
     - Gate reads are spaced by ``GATE_CFG.GAP`` clocks, with a reset value
       that covers the longest DDR5 read preamble and postamble. The DRAM
       model drives no preamble between seamless reads.
     - ``gate_phase``, ``gate_glitch``, ``centring_0`` to ``centring_9``
   * - S7
     - With a leveling stable-run setting of 1, noise at the falling CK edge is
       taken for the rising edge.
     - high
     - ``LVL_CFG.STABLE`` resets to 4 and the specification states its
       minimum against the feedback noise width.
     - ``level_stable_min``
   * - S8
     - The largest-error pick breaks ties by the lowest index, so with a
       window length below the number of dirty groups the highest groups wait
       for many windows.
     - medium
     - A round-robin pointer in front of the masked priority encoder rotates
       the priority among equal error classes, and the specification bounds
       the wait in windows.
     - ``track_fair``, update unit testbench
   * - S9
     - An oscillator count read through a lane outside its eye moves a whole
       group's write codes to the end of their range.
     - high
     - Settle measures the oscillator only after its read rounds, and a count
       farther than ``TRK_PRED.OSC_BOUND`` from the baseline is discarded and
       reported, never applied.
     - ``track_osc_bound``, tracking unit testbench
   * - S10
     - The testbench models drive their outputs from uninitialised state
       before reset, so no test could start from random initial state.
     - medium
     - The models start idle, and every top-level run starts from random
       initial state with a seed drawn from the test name.
     - every test of ``make test``
   * - S11
     - The register block drove six control members of the configuration
       interface (start, abort, apply, the tracking and settle enables and the
       rank enables) while its child held the same modport. Simulation of the
       flattened design was right, but synthesis, which keeps the hierarchy,
       saw two drivers and tied the members off, so the netlist never started
       a program.
     - high
     - Every interface member is driven in one module only. The child that
       holds the modport drives the six members from ports of its own.
     - ``make elab`` (hierarchy kept), ``make netlist`` (smoke test on the
       netlist, conflicting drivers fail the target)
   * - T1
     - A ramp that starts just after a window, with the code a twentieth of a
       step under its centre and no rate yet: the target rounds a step short,
       the code moves one step, the offset after the window freezes near -1
       and the error reaches -3 before every later window.
     - high
     - Targets lead by ``LEAD`` plus half the pass interval and round toward
       a clear rate, the rate is shared by a group, and the acquisition budget
       of the design description sums to 0.74 step on average. The loop model
       still misses on about 2 % of lanes, so the ramp tests are listed.
     - ``track_ramp_late``, ``track_ramp_late_mirror`` (phase 200 starts a
       twentieth of a step in), ``track_ramp_handoff``,
       ``track_ramp_handoff_mirror``
   * - T2
     - A settle that ends on every lane's innovation of one round: with three
       steps of jitter all 160 lanes pass together in about 1.5 % of rounds,
       so a working loop runs to its round limit and reports not settled.
     - high
     - Settle runs ``SETTLE_CFG.ROUNDS`` rounds and then checks each live
       lane's innovation averaged over the last ``2^SETTLE_CHK.CHECK`` rounds
       against ``SETTLE_CHK.BOUND`` (4.8 times that average's deviation).
     - ``track_ramp_handoff`` and ``track_ramp_handoff_mirror`` (four
       settles each), ``settle_offset``, ``settle_no_drift``,
       ``track_settle``
   * - T3
     - A restart under the ramp with grants every 8,000 clocks, whose settle
       targets are written for the training grant delay, is applied 1.95
       steps behind. In a traffic gap with targets written only on votes the
       last target is reached and the error grows to -4.
     - high
     - Each shadow code carries the step limit of the write that made it
       pending. Settle read targets lead by the clocks since the previous
       pass while the rates are held and by the tracking lead after that,
       both about one grant interval on a grid, and settle write targets lead by
       the interval of settle's windows once the rank has had a tracking
       count or a count without a rate since its baseline. Every
       read target is rewritten at each pass interval, and a phase advances
       by its rate through a traffic gap.
     - ``track_restart_slow``, ``track_traffic_gap``
   * - T4
     - A controller that counts 8,000 clocks from its previous grant, with a
       late grant: the centre moves 2 + d/4,000 steps while the code moves
       two, and the loss stays.
     - medium
     - The tracking tests grant on a fixed 8,000-clock grid, and
       ``track_late_grant`` measures the cost of one late slot.
     - ``track_late_grant``
   * - T5
     - A detector scaled by the leading one of its vote count has a gain
       between 1 and 2, so a quiet lane dithers and its phase noise doubles.
     - medium
     - A lane is measured once its collection holds ``2^TRK_LOOP.VOTES``
       votes, with the votes' age in the prediction, and a group's innovation
       sum is scaled by a constant reciprocal of its live-lane count.
     - ``track_traffic_mix``
   * - T6
     - The channel model draws one whole-step jitter value per lane and
       burst, so at a fixed code a lane's votes do not depend on where its
       centre lies between two codes. A lane at rest holds either neighbour,
       and a ramp that starts with it just under a step low freezes the
       offset near -1 before any lag is added.
     - high
     - The channel model draws data-lane jitter in 1/64 of a fine step, as a
       real channel's is continuous. The group's DQS jitter stays in whole
       steps. The whole-step case stays in the suite.
     - ``track_target``, ``track_target_integer_jitter``
   * - T7
     - With the specified detector slope of 16 per step of jitter, a channel
       of one step saturates the detector at one step. A code led past that
       range reads as a centre ahead of the phase, so settle winds the group
       rate up and the lead carries the targets tens of steps away.
     - high
     - A full lane with at least seven eighths of its votes on one side only
       bounds the centre, and its innovation is set to 0 when it points back
       from that bound. The tests program the slope for their channel's
       jitter.
     - ``track_target_low_jitter``, ``track_osc_bound``, ``abort_settle``,
       ``track_restart_drain``, ``make unit-trk`` (``settle_ramp_1``)
   * - F1
     - Gate step with DDR5's one-clock read preamble and a toggling pattern
       (1,0,1,0,...) on a group whose DQS edges sit within two fine steps of
       the phase-0 samples: one wrong sample early in the first read moves its
       lowest match two UI later, the second read agrees there, and the gate
       lands two to six UI late with status OK.
     - high
     - A phase is clean only when every read equals the first over the first
       read's match. Both beat phases always run, and a group keeps the clean
       phase with the lower expected edge, because noise near an edge can
       only move the match later.
       The window opens a beat ahead of the preamble, so that ``LATENCY``
       one beat above the round trip still holds a preamble that starts
       high. A glitch that reads with the preamble as a toggling pattern is
       rejected by a pattern that runs one beat past the burst.
     - ``gate_short_preamble``, ``gate_short_preamble_one_read``,
       ``gate_probe_preambles``, ``gate_probe_alias``,
       ``gate_probe_latency`` (listed), ``gate_probe_burst_end``,
       ``make unit-lvl`` (the ``gate_toggle`` cases)
   * - F2
     - A stop of tracking after which the drift has come to rest: the
       restart advanced every phase by the kept rate over the stop, settle's
       first window moved the codes eight steps, and codes led past the
       detector's range were never taken back (one group ended 130 steps off).
       A write count 32,768 clocks or more after the previous one corrected up
       to three times its rate error.
     - high
     - A restart predicts nothing over the stop. Each read phase starts at
       its active code, the write loop starts without a rate, and the read
       rates that tracking had carry the phases only through the settle
       rounds that hold them before they are cleared and learned again (F8).
       A write count corrects at most its own rate error after any gap.
     - ``track_restart_hold``, ``track_restart_probe_short``,
       ``track_restart_probe_long``, ``track_restart_probe_reverse``,
       ``track_restart_probe_grid``, ``track_stop``, ``abort_track``,
       ``make unit-trk`` (``restart_still``)
   * - F3
     - A table PRE without ``PRE_ALL`` whose COL field holds bit 10 reached
       the port as a precharge of all banks.
     - medium
     - A table PRE carries ``cmd_col`` 0 apart from bit 10, which follows
       ``PRE_ALL``.
     - ``table_precharge``, ``make unit-cmd``
   * - F4
     - An abort or timeout of settle reached the tracking unit a clock late,
       so a new settle read was presented two clocks after the abort's write.
     - medium
     - The stop is handed to the tracking unit in the clock in which the
       sequencer takes it.
     - ``settle_stop_reads``, ``make unit-seq``
   * - F5
     - An abort within three clocks after an exit range's last command was
       accepted found the range not yet done, so cleanup sent the whole range
       again (a range that leaves a training mode, opens a row or captures an
       MRR).
     - medium
     - A range counts as run to its end from the clock after its last entry
       is taken (its last command accepted, or a last ``WAIT`` started),
       through a completion pulse of the job port that a stop never gives.
     - ``abort_exit_range``, ``exit_range_probe``, ``make unit-seq``
       (``abort_exit_delay0`` to ``abort_exit_delay10``)
   * - F6
     - The minimum port delays of the unit layouts (50 ps in and out) loosened
       hold at every output by about 60 ps against a neighbour's flop that
       captures the port directly.
     - medium
     - The minimum delays come from the fast library's flop: 32 ps
       clock-to-output at the inputs and minus a 14 ps hold time at the
       outputs.
     - ``make pnr``
   * - F7
     - Gate step with the two-clock preamble, a pattern one beat past the
       burst and three reads, where a glitch of 1 UI comes before the
       preamble in about half of the bursts, one or two UI ahead of it: the
       window that opens a beat ahead of the preamble holds the glitch in
       some reads only, both phases were called unclean, and 10 to 40 of 40
       groups failed.
     - high
     - Reads are compared with the first read over its match only, so bits
       below the preamble's match do not spoil a phase.
     - ``gate_glitch_intermittent``, ``corner_one_rank``, ``make unit-lvl``
       (``gate_glitch``)
   * - F8
     - A restart of tracking under a ramp of one step per 4,000 clocks that
       runs on, grants every 8,000 clocks: the restart cleared the read
       rates, so the four settle rounds that hold them (32,000 clocks) left
       the phases behind a drift of eight steps, the codes fell past the
       detector's range, and settle handed over read codes 13 to 16 steps
       off. Oscillator counts read through lanes outside their eyes then
       drove one rank's write codes 28 to 30 steps off. The write loop's
       second count after the restart learned half of the rate, so its codes
       handed over a step further behind than before the stop and, moving
       two steps a window like the ramp, never caught up.
     - high
     - The held rounds of a restart's settle keep the rates of tracking and
       lead their targets along them (F9), and the next round clears the
       rates, so a drift that stopped during the stop leaves no rate behind.
       The write loop's
       second count of a rank after a restart takes its least shift from
       ``LEAD`` instead of ``KI_SHIFT``, as every count after one without a
       rate does (F10).
     - ``track_restart_ramp_grid``, ``track_restart_ramp_prompt``,
       ``track_restart_hold``, ``track_restart_probe_grid``,
       ``make unit-trk`` (``restart_ramp``, ``restart_ramp_grid``,
       ``restart_still``)
   * - F9
     - A restart of tracking on a channel of one step of jitter
       (``DET_GAIN`` 16) under a ramp of one step per 4,000 clocks that runs
       on, grants every 8,000 clocks: the held settle rounds took no lead, so
       every read code was read about two steps behind the centre that the
       kept rate followed, saturated, and gave no measurement. The round that
       cleared the rates then left a drift of two steps a round against a
       detector of one, the rate wound up and overshot, and settle handed
       over read codes 8 to 11 steps ahead with ``SETTLE_OK`` 1. A program's
       settle under a ramp that starts with it handed over codes 5 to 9 steps
       ahead on the same channel and grid.
     - high
     - A settle round that holds the rates leads its targets by the clocks
       since the previous pass, at most by the tracking lead, so its next
       round reads them near the centre that the phase and kept rate
       predict. A saturated collection of
       a settle round takes its centre at least two steps from its code,
       so a phase that is several steps off closes in a few rounds on a
       one-step channel.
     - ``track_restart_ramp_grid_one_step``, ``settle_ramp_grid_one_step``,
       ``settle_ramp_grid``, ``track_restart_ramp_grid``,
       ``track_restart_probe_grid``, ``make unit-trk``
       (``restart_ramp_grid_1``, ``restart_still_grid_1``,
       ``settle_ramp_grid_1``, ``settle_ramp_grid_3``)
   * - F10
     - A program's settle under a ramp of one step per 4,000 clocks that
       starts with settle, grants every 8,000 clocks from then on: each
       rank's first settle count came over 65,535 clocks after its baseline
       and gave no rate, the second learned about half of the rate at
       ``KI_SHIFT``, and the hand-off write target took no lead because the
       rank had made no tracking measurement since its baseline. The window a
       grant interval later applied the codes about two steps behind the
       centre, and tracking, moving them two steps a window like the ramp,
       never caught up (worst write error 3.14 to 4.09 steps).
     - high
     - A count without a rate, after a restart or a gap of 65,535 clocks,
       makes the rank's next count take its least shift from ``LEAD`` and
       lets the rank's settle write targets take the lead of settle's window
       interval. The first count after a baseline still gives neither.
     - ``settle_ramp_grid``, ``settle_ramp_grid_one_step``,
       ``make unit-trk`` (``settle_write_grid``)
   * - F11
     - A restart of tracking on a channel of three steps of jitter under a
       ramp of one step per 4,000 clocks that runs on, grants every 8,000
       clocks (``track_restart_ramp_grid``, channel 3001): the two passes
       after the settle rounds took no measurement, so the hand-off read
       codes rested on the phases of the last round carried by the learned
       rates over the two oscillator windows, 16,000 clocks. One group
       learned 0.87 of the ramp's rate in its last rounds, and two of its
       codes handed over 1.05 steps behind the centre at the hand-off window.
       Tracking, moving them two steps a window like the ramp, kept them 3.05
       steps behind. The read model left such a code in one restart in 19
       on channels of three steps.
     - high
     - Each pass after the rounds takes the votes of reads of its own, made
       after the window before it as a round's are, by tracking rules, so
       the hand-off codes rest on a measurement one window old. The read
       model leaves such a code in 6 of 2,000 restarts.
     - ``track_restart_ramp_grid``, ``track_restart_ramp_prompt``,
       ``settle_ramp_grid``, ``make unit-trk``,
       ``scripts/read_loop_budget.py --handoff 2000``
   * - F12
     - A program with settle and without tracking, then a program that
       retrains the read eye and starts tracking without settle: the flag
       that marks settle's hand-off was still set, so tracking started
       without its initialisation, from the first program's phases and
       rates. With the centres 6 steps away the first window moved most
       read codes back toward the old centres, and the loop then ran codes
       out of their eyes (worst read error 213 steps).
     - high
     - A program start clears the hand-off flag, so a tracking start without
       settle always initialises the loop.
     - ``track_start_after_settle``, ``track_start_after_settle_mirror``,
       ``make unit-trk`` (``handed_stale``)
   * - F13
     - A window that changes a group's read code in the clock in which a
       pass takes that group's collections: the measurement paired the new
       code with votes counted under the old one (a balanced collection at
       code 100 with the code moved to 102 gave targets of 102).
     - medium
     - A visit takes the code under which its collection was counted, held
       by the vote counter beside the collection.
     - ``make unit-trk`` (``take_code``)
   * - F14
     - Tracking started without settle kept the partial collections of the
       program's own reads for its first measurement, because votes were
       cleared only at the start of a settle round.
     - medium
     - Every initialisation clears the collections.
     - ``track_start_no_settle_votes``, ``make unit-trk`` (``init_votes``)
   * - F15
     - The first pass of tracking came one clock short of ``INTERVAL`` after
       hand-off, against the rule that passes are ``INTERVAL`` apart.
     - low
     - The first pass of tracking starts ``INTERVAL`` clocks after
       hand-off, as the specification now states.
     - ``make unit-trk`` (``first_pass``)
   * - F16
     - An oscillator count that failed ``OSC_BOUND`` in every group restarted
       the rank's gap, so the next count's rate update took the step since
       the last accepted count over half its span (a ramp of one count per
       1,000 clocks with the rank measured every 2,000 clocks moved the rate
       12 %).
     - medium
     - Each group keeps the age of its last accepted count at a reject, and
       its next gap spans both measurements.
     - ``track_osc_reject_ramp``, ``make unit-trk`` (``osc_gap``)
   * - F17
     - With ``LEAD`` and ``WAIT`` near their maximum and a read range of
       more than about 32,770 clocks, the lead of a write target wrapped in
       its 17-bit sum and the codes went 15 steps low.
     - low
     - The sum saturates at 65,535 clocks, as the lead ``U`` of the read
       loop does.
     - ``make unit-trk`` (``osc_span``)
