Known issues
============

This list holds every test that runs and fails, every target of the
requirements that is not met (with its best measured figure), every feature
that is not built yet, and every weakness found by reasoning or by a probe.
A failing test is listed under "Failing tests" with the messages it fails
on, and any other failure of that test fails the run.

Failing tests
-------------

A bullet gives the test's name in literal text, the words "fails on" and one
or more message stems in literal text, separated by commas or "and". A stem
can be followed by a bound (for example ``read error`` up to 3.95 steps),
which is the largest error in fine steps that the test may print after that
stem. The test target counts a listed test as a known failure only when all
of these hold:

* its log holds the test's own end line ``TEST <name> FAILED (<n> errors)``,
* the log holds ``<n>`` error lines of the testbench, so that none was left
  unprinted,
* every ``ERROR`` line of the log, with its clock removed, contains one of the
  stems as a fixed string,
* every ``ERROR`` line that contains a bounded stem carries a figure right
  after the stem (``read error -3.05 at clock ...``), and the magnitude of that
  figure does not exceed the bound.

A line whose figure is missing or cannot be read fails the run. The bound of
a tracking bullet is its worst read error, rounded up to a multiple of
0.05 step, plus 0.5 step for the movement of the figures from run to run.

A watchdog time-out, a bound checker error, a reference model error, a
command stream error, a simulator error, a crash or a missing log fails the
run whatever the bullet says, and so does any line that no stem matches. Unit testbenches are not
listed, because their logs share no end line, so a failing unit testbench
fails the run.

Figures are those of one run of each test on the current design. The
tracking figures move by up to a step with the timing of a run,
and the same design met or missed the tracking target (``track_target``) in
runs whose register writes differed by two.

* ``track_ramp_handoff`` fails on ``read error`` up to 4.55 steps,
  ``at its first full window`` and ``toward a target``. Each of the four
  ramps starts at the hand-off of a restart, 200, 2,000, 4,000 and 7,800
  clocks after a grant slot, so the loop meets it with a rate learned while
  the drift was at rest. The worst read errors are 3.01, 3.45, 4.05 and
  3.00 steps (14, 1, 80 and 0 lanes over). The lag at the first saturated
  window freezes the read codes 1.01 to 2.06 steps behind the centre, over
  the one step that the frozen-offset check allows. A read code can move
  one step toward a target more than 3 steps away, for the reason given
  under ``track_ramp_handoff_mirror``.
* ``track_ramp_handoff_mirror`` fails on ``read error`` up to 3.55 steps,
  ``at its first full window`` and ``toward a target``. The same ramps with
  the directions swapped reach 3.01, 2.46, 3.05 and 3.00 steps (8, 0, 43
  and 20 lanes over), with first-window offsets of 1.01 to 1.06 steps
  behind. One read code moved one step in a window whose centre, led by a
  grant interval, lay 3.05 steps away, where the test expects the full two.
  A code moves toward the design's own target by up to two steps, so that
  target lay one step from the code, short of the led centre by the lag
  that gives the read error.
* ``track_ramp_late`` fails on ``read error`` up to 4.55 steps,
  ``at its first full window`` and ``toward a target``. Ramps that start
  after 100,000 quiet clocks of tracking reach 3.00, 3.45, 4.05 and 4.00
  steps of read error at the four phases (0, 1, 28 and 1 lanes over), with
  first-window offsets of 1.01 to 2.06 steps behind. The read loop's budget
  of the first saturated window closes on average (0.74 step in the design
  description) but not for every lane. Three read codes moved one step
  toward a centre 3.05 steps away, for the reason given under
  ``track_ramp_handoff_mirror``.
* ``track_ramp_late_mirror`` fails on ``read error`` up to 4.50 steps,
  ``at its first full window`` and ``toward a target``. The same ramps with
  the directions swapped reach 3.00, 2.45, 3.05 and 4.00 steps (0, 0, 42
  and 1 lanes over), with first-window offsets of 1.01 to 2.01 steps
  behind.
* ``track_traffic_mix`` fails on ``read error`` up to 4.00 steps,
  ``at its first full window`` and ``of the quiet samples``. With 80 % of
  the controller's reads on rank 0 and 20 % on rank 1 the worst read error
  under the ramp is 3.50 steps (10 lanes of rank 1, 1.51 steps behind at
  their first full window). Before the ramp, 18.0 % of rank 0's and 36.4 %
  of rank 1's samples have a read code more than half a step off its
  centre, against a limit of 10 %. The limit assumes that each centre lies
  on a code. With centres spread over the step, a quarter step of phase
  noise leaves about 20 % of samples more than half a step off (by
  reasoning, not measured), so the check fails on rank 0 by a defect of the
  test. Rank 1 has about a fifth of rank 0's votes (119 against 500 per lane
  per 1,000 clocks), and whether its higher share is a weakness of the loop
  cannot be told from this check until its limit is mended.
* ``track_traffic_gap`` fails on ``read error`` up to 4.00 steps and
  ``at its first full window``. One read code of rank 0 freezes 1.51 steps
  behind at the first full window of the ramp and reaches 3.50 steps. This
  is the tracking miss listed under "Missed targets". The test passed on the
  design before the passes after the settle rounds took reads of their own
  (2.50 steps), because that design drew other jitter and traffic. Over
  the 6 further channels of ``make sweep-scenarios`` both designs reach
  2.50 to 3.50 steps, over the target on 3.
* ``track_late_grant`` fails on ``read error`` up to 4.25 steps. One read
  code of rank 0 freezes 1.51 steps behind at the first full window, and
  the late grant adds its quarter step, for 3.75 steps. The test passed on
  the design before the passes after the settle rounds took reads of their
  own (2.75 steps). Over the 6 further channels of ``make sweep-scenarios``
  both designs reach 2.75 to 3.76 steps, over the target on 3.
* ``track_restart_probe_short`` fails on ``read error`` up to 3.55 steps.
  In its second case, a drift that falls half a step per 4,000 clocks on
  through a stop of 2,000 clocks under prompt grants, one read code of rank
  0 reaches 3.03 steps behind its centre after the restart (the other codes
  stay within 2.7). The test passed on the design before the passes after
  the settle rounds took reads of their own (2.72 steps in that case, with
  the same checks). A code that prompt grants move after every pass keeps
  the phase noise of its lane, and this lane's tail reaches past the
  target by 0.03 step.

* ``gate_probe_latency`` fails on ``preamble edge less FRACTION``, in its
  two runs with a glitch of 1 UI two beats before the one-clock preamble,
  ``PAT_LEN`` 10 and ``LATENCY`` one beat low. The window that opens a beat
  ahead of the preamble holds the glitch, and glitch and preamble read 1, 0,
  1, 0 like a preamble two beats earlier. A toggling pattern that ends
  inside the burst cannot tell them apart, and the specification says that
  such a pattern may take the glitch. All 80 groups of those runs took it
  (126 to 130 steps early), each as the rule gives for its windows. A
  pattern that runs one beat past the burst (``PAT_LEN = PRE_BEATS + 17``)
  rejects the glitch (``gate_probe_burst_end``), so firmware must program
  one wherever a glitch can precede a preamble that starts high. The runs
  with ``LATENCY`` one beat above or below the round trip and the glitch
  runs with the two-clock preamble have every group on the edge. On the
  fine5 and fine7 training-only builds the test failed in the same way (16
  of 160 groups, all in the glitch runs).

Features not built
------------------

* Neither the default build nor the whole top is laid out, and a path that
  crosses units is timed per unit only. ``make pnr`` lays out the eight
  units one at a time, each at the layout size (one rank of four groups of
  four bits) from the one configuration and constraint file. All eight are
  finished with the present design and constraints and pass
  ``syn/check_pnr.sh``: every net routed, no router DRC violation, and no
  negative setup or hold slack at either corner (slack in ps). The run time
  is that of the whole flow, placement on two cores and
  detailed routing on two to five.

  ========  ======  ==========  ================  ================  =======
  Unit      Cells   Area (um2)  Slow setup/hold   Fast setup/hold   Run
  ========  ======  ==========  ================  ================  =======
  gly_seq   2,622   476         +251 / +30        +502 / +17        14 min
  gly_lvl   8,232   1,241       +900 / +34        +1,347 / +21      29 min
  gly_cmd   14,805  2,131       +238 / +51        +503 / +23        102 min
  gly_eye   19,763  2,659       +438 / +66        +596 / +18        131 min
  gly_regs  24,176  4,418       +90 / +45         +428 / +5         74 min
  gly_trk   50,617  8,956       +164 / +35        +1,014 / +10      99 min
  gly_upd   11,086  1,588       +109 / +33        +451 / +21        62 min
  gly_cmp   18,939  2,894       +62 / +33         +424 / +16        75 min
  ========  ======  ==========  ================  ================  =======

  gly_seq's setup slack fell from +718 ps because the stop of settle now
  reaches gly_trk in the clock in which the sequencer takes it, through the
  step timer's compare and the cleanup entry. The ``phyupd_ack`` input of gly_upd
  has 1,143 ps of setup slack at the slow corner. Detailed routing
  of gly_regs and gly_trk takes 12 to 16 GB, so two of them cannot run side
  by side on a machine of 23 GB, and a gly_trk run beside testbench builds
  was stopped by the kernel for want of memory. The ledger head of gly_cmd has 981 ps of
  setup slack at the slow corner. gly_cmd ran beside another layout and
  testbench builds, hence its longer run time.
* A unit has 3,900 to 5,200 port bits, most of them the configuration and
  code interfaces, and most without a load. Its die is sized for its pins,
  placed two tracks apart, so the cells fill a small part of the core.
  gly_trk is the exception, with a die sized for a utilization of about
  37 %, because at the die its pins need its cells fill 58 % of the core
  and detailed routing did not finish in hours.

Missed targets
--------------

* Tracking error: the target is 3 fine steps under the ramp of one step
  per 4,000 clocks with grants every 8,000 clocks. ``track_target`` meets it
  on its own channel (worst read error 2.74 steps, write 1.74, no lane
  over), but not over channels and ramp phases. ``make sweep-tracking`` ran
  ``track_target`` on 24 further channels, each with a rising and a falling
  ramp that starts 0 to 8,000 clocks after hand-off at a drawn phase against
  the grant grid. The worst read error was 2.38 to 4.47 steps (median 3.20
  rising and 3.12 falling), over 3 steps in 31 of the 48 runs, and the write
  error stayed within the target (worst 2.80). That sweep ran on the design
  before the restart change. ``make sweep-scenarios`` ran four scenarios on
  6 further channels each, with the tests' own gap and lateness, on the
  present design: a traffic gap 2.50 to 3.50 steps (3 over), one late grant
  2.75 to 3.75 (3 over), 80 % of the reads on rank 0 3.50 (6 over), and
  ramps after 100,000 quiet clocks 2.45 to 4.00 (14 of 24 ramps over). On
  the design whose passes after the settle rounds took no reads the same
  sweep gave 2.50 to 3.50, 2.75 to 3.76, 3.49 to 4.50 and 2.46 to 4.05
  (3, 3, 6 and 20 over). Before their stops the six channels of
  ``track_restart_ramp_grid`` (tracking after a program's settle, reported
  and not checked) reach 2.56 to 4.05 steps, one over. The loop's model (``scripts/read_loop_budget.py``) misses 3
  steps on 46 of 1,920 lanes (worst 3.50). The cause is the lag of the
  first saturated window after a ramp starts, which freezes codes 1 to 2
  steps behind the centre.
* Read centring: the target is 2 fine steps on every channel. The channel
  model places every eye centre on a whole fine step, so its misses come in
  whole steps, and over the ten centring tests and 40 further channels (each
  with 16 Vref points and with 8, ``make sweep-centring`` and
  ``make sweep-centring-field``) the worst read error is exactly 2.00 steps
  and the worst write error 2.00. On channels whose centres lie between
  codes, misses of 2.02 and 2.07 steps have been reported, because a centre
  is taken as ``(LEFT + RIGHT + 1) >> 1`` from the edges of one noisy sweep
  and keeps no margin under 3 steps of jitter. The target is therefore
  missed on such channels (worst 2.07 steps), and the model cannot show a
  miss under one step.
* Clock: the default build meets 2.78 ns at the floorplan stage only, and
  routed timing exists for the eight units alone. The
  default build's synthesis (496,869 cells) and floorplan-stage timing
  (+452 ps) come from one ``make synth`` run of the present design, which
  took 95 minutes beside two layout jobs and the CI run, most of it in ABC
  mapping. The
  earlier layout of the whole top at the layout size met setup and hold
  after clock-tree synthesis, and after global routing missed hold by up to
  2.6 ps at two inputs of an oscillator baseline memory macro at the fast
  corner. A unit
  laid out alone is timed with 1,000 ps of each period given to the
  neighbour at every port, so a path that crosses units is not timed as a
  whole.

Weaknesses
----------

* A lane closed at the nominal Vref point joins its group only at a point
  where every live lane of the group is open, so a lane whose eye opens only
  at points where another lane of its group is closed is failed.
* The scan of a lane closed at the nominal Vref point steps a quarter UI and
  can miss a passing run narrower than that (an eye below about 0.35 UI at
  ``FINE_W`` 6 or 0.44 UI at ``FINE_W`` 5 with three steps of jitter).
* Until the read-eye step ends, an eye-map read can return the first word of a
  point that is rewritten later, as the specification states.
* At a step boundary ``STATUS`` can name the next program entry in
  ``PROG_IDX`` while ``STEP`` still gives the type of the entry before it
  (``budget`` read 0x00240401, entry 4 with step 4 where entry 4 is a read
  eye). The specification does not say whether the fields of ``STATUS``
  change together, and the order checker accepts the type of either entry.
* Seventeen line points and eight branch points of the design are reached
  by no test, and ``make coverage`` lists them in build/coverage. Nine are the
  arms of the reciprocal table in gly_trk_pi, whose arms leave the function
  by return (see the next item), and one is the default arm of the hand-off
  state in gly_seq_settle, whose four states fill their two bits. The others
  are in gly_cmd_gen, gly_eye_lane, gly_eye_vref, gly_lvl, gly_trk,
  gly_trk_osc (a halt while the oscillator job waits or drains), gly_trk_pi
  (the limits of a target at the ends of its range), gly_trk_vote
  and gly_upd.
* Verilator 5.052 does not count an arm that leaves a function by return.
  Such arms in gly_regs_cfg, gly_lvl and gly_upd are excluded from coverage,
  so their coverage is not measured.
* The corner builds of the test target use four groups and train two
  channels each.
* The gate probes (``gate_probe_preambles``, ``gate_probe_alias``,
  ``gate_probe_latency`` and ``gate_probe_burst_end``) run in the test
  target on the default build only. On the fine5 and fine7 training-only
  builds the first three were run by hand, where the first two passed and
  the third failed as listed above.
* The gate window holds 32 beats and opens a beat ahead of the preamble, so
  a pattern of 30 or more beats does not fit at every DQS offset and
  ``LATENCY``, and the group fails. In the gate probes 45 of 1,440 groups
  failed this way, all with ``PAT_LEN`` 31. A pattern that reaches one beat
  past the burst is at most 25 beats long.
* The ``phyupd_ack`` input and the ledger head feed several thousand flop
  enables. In the units laid out alone, ``phyupd_ack`` has 1,143 ps of setup
  slack at the slow corner and 1,472 ps at the fast one in the routed layout
  of gly_upd, and the ledger head 981 and 1,379 ps in the routed layout of
  gly_cmd. In the default build they are timed at the floorplan
  stage only, without the wires of a placement.
* The result and eye-map memories use the 256 x 32 macro even where a word
  holds 16 bits.
* A code-window write can wait for one latency-step burst of the sequencer
  (one item per group) at the shadow port, which the refusal of the window
  while a step runs rules out in use.
* Under a ramp that runs through a program's settle with prompt grants, the
  write loop starts tracking with about a tenth of the ramp's rate, because
  the two settle counts of a rank are only a prompt window apart, and
  tracking learns the rest. The loop arithmetic run by
  ``scripts/write_loop_budget.py`` leaves a code up to 0.54 steps behind after
  the first window that moves it by two, with a phase error there of up to
  0.42 steps, or 0.68 steps with oscillator noise of one count. The worst
  write error in that run is 2.53 steps, and 3.05 with that noise, over the
  target by 0.05. The second count takes its least shift from ``LEAD``, which
  doubles the rate error that one count of noise leaves against
  ``KI_SHIFT`` 14. When tracking starts 300 clocks after the second count
  instead of after its grant, the model gives 3.32 steps with noise, against
  2.82 if that count took ``KI_SHIFT``. With settle windows on the
  8,000-clock grid it gives 2.13 steps, and 2.88 with noise.
* A rank whose first settle count comes less than 65,535 clocks after its
  baseline learns its rate from the step since the baseline, and its settle
  write targets take no lead. With the settle windows on the 8,000-clock
  grid that needs fewer settle rounds than the specified 16 (about eight or
  fewer for the rank trained last), and a ramp under way then leaves the
  hand-off write codes up to about two steps behind, which tracking on the
  grid does not recover. No test runs this case.
* A restart of tracking through settle takes about 13,300 clocks when the
  controller grants at once (13,064 to 13,598 in
  ``track_restart_ramp_prompt``).
* ``track_fair`` bounds the wait of a pending group by every group that was
  in the largest error class at a window's opening or was applied while it
  waited, because groups that join the class ahead of it delay it as the
  specification allows. The bound therefore grows with the joins, up to
  ``ceil(RANKS * GROUPS / WIN_LEN)`` windows, and the test does not follow
  the pointer itself.
* Without drift, settle can move a read code that sits on the channel's
  centre by two steps (``settle_no_drift``, rank 0 lane 14 from 122 to 120
  with the centre at 122.00), because the target keeps the loop's phase
  noise and rounds toward a rate learned from that noise. The specification
  gives no closer bound for read codes at hand-off than the centring target
  of 2 steps, which the settle tests apply.
* The settle case of the tracking unit testbench checks the codes at hand-off
  only and prints the tracking error after it.
* With whole-step data-lane jitter (the channel's ``integer_jitter``, used
  only by ``track_target_integer_jitter``) the read detector cannot resolve
  the centre inside one step, because at a fixed code a lane's votes do not
  depend on where the centre lies between two codes. That test passes in
  the measured run (2.73 steps). The default channel draws data-lane jitter
  in 1/64 of a step.
* A window with budget left waits for shadow writes that are on their way
  into the class registers. A stream of writes, at least one every second
  clock, to pairs that the window has not applied and that each leave their
  pair clean keeps the window open without applying anything. No source
  writes at that rate, and no test or proof bounds the window's length in
  clocks.
* On the netlist the shadow limit flags are not visible, so ``gly_chk_step``
  and ``gly_chk_carry`` do not check the two-step limit there.
* Mutant row 21 is caught only by the sequencer unit testbench, whose compare
  model lets ``idle`` trail a read by two clocks as the design allows.
  gly_cmp trails by one, so at the top level the fault only starts the next
  job two clocks earlier, which no top-level test checks.
* The sequencer unit testbench drives every step kind, settle, hand-off,
  restart, abort, timeout and stuck cleanup through models whose timing is
  its own. It does not check the DRAM's rows and training modes after a
  cleanup, and its only aborts during an exit range are those of a table
  step (``abort_exit_delay0`` to ``abort_exit_delay10``).
* The command unit testbench ties the command hold low. The hold is checked
  at its source by the update unit testbench (it leads every training and
  firmware request by a clock) and at the command port by
  ``gly_chk_handshake`` in the top-level tests.
* The controller model programs no row active time (tRAS) and no read to
  precharge time, so neither is enforced by ``cmd_ready`` nor checked by the
  DRAM model. Refresh is not seen by the DRAM model either.
* The DRAM model's command check was run on copies with faults planted in
  the controller model and the firmware table. The ``pre_to_act``,
  ``act_to_rd``, open-bank, closed-bank and leveling-mode rules fired. The
  read-burst overlap rule did not, because no test of those builds switches
  ranks within a burst.
* The job port's accepted, accepted-kind and ledger-empty outputs feed no
  unit. A lint waiver covers them.
* The order checker (gly_chk_order) follows the program only. It does not
  follow settle or tracking traffic. At a Vref point other than the nominal
  one it checks the shape of each lane's walk but not its start code or
  whether the lane should have passed or failed a position, and it does not
  check the gate's beat code against ``LATENCY`` or where a fine window
  starts against the votes before it. Two neighbouring Vref points with the
  same code are not told apart. Once a timeout can have ended a step it stops
  following the program until the next ``START``.
* The layout report finds the ledger head as every flop loaded from the read
  pointer's next-value nets, because synthesis duplicates the pointer and only
  the copy drives the head. A buffer placed between those nets and the copy
  would hide it again. The report prints the number of flops it found.
* A saturated collection of a tracking pass whose innovation points back
  from its bound is set to 0, so on a channel with one step of jitter a code
  led more than a step past its centre gives its lane no measurement. A
  phase that runs ahead of the centre while its code leads past the range is
  corrected only in the part of a grant interval in which the centre comes
  back within one step of the code, so in tracking on such a channel a wrong
  rate is corrected slowly. The settle rounds that learn the rate carry the
  tracking lead, so under prompt grants on such a channel their codes lie
  about two steps ahead of the centre, at the edge of the two steps at which
  settle takes a saturated centre, and they learn the rate mainly from codes
  that come back inside that range.
* ``track_restart_hold`` reports, and does not check, the error during its
  ramps before the stops, whose grants are prompt: 3.51 and 3.68 steps read
  and 2.66 and 2.43 write. The test checks the target after each restart,
  because its stimulus is the restart over which the drift came to rest.
  The ``track_restart_probe_*`` tests report the ramps before their stops in
  the same way (up to 3.53 steps read in ``track_restart_probe_short`` and
  ``track_restart_probe_long``, whose tracking grants are prompt, and 3.27
  and 3.46 in ``track_restart_probe_reverse`` and
  ``track_restart_probe_grid``, whose tracking grants come every 8,000
  clocks, where a ramp reverses the drift that tracking had learned).
* A restart keeps the read rates only through the settle rounds that hold
  them and hands over rates learned in its own rounds, and the write loop
  starts without a rate. Under prompt grants the rounds learn about half of
  a ramp's read rate (0.46 in the read model) and the write loop's second
  count about a tenth of its write rate, and tracking learns the rest. The write loop's model puts
  the worst write error after a restart under the ramp with prompt grants at
  2.53 steps, and at 3.03 with oscillator noise of one count, over the
  target by 0.03. After a 65,535-clock stop under a running ramp the read
  model's prompt rounds overshoot to 1.75 times the ramp's rate and hand
  codes over 2.7 steps ahead (2.5 steps at 2.15 times the rate with one step
  of jitter). The restarts under a running ramp that the
  tests run stay within the target (``track_restart_ramp_grid``,
  ``track_restart_ramp_prompt``, ``track_restart_slow`` after its restart,
  ``track_stop``, ``abort_track``, ``track_restart_drain``), and so do the
  restarts of the ``track_restart_probe_*`` tests.
* With one step of jitter, a restart after a stop of 65,535 clocks under a
  running ramp starts its codes about 14 steps behind. The rounds that hold
  the rate close four steps of that, and the rounds that learn the rate take
  the rest for drift, so the read model's 16 rounds on the 8,000-clock grid
  hand codes over 7.9 steps ahead at 1.36 times the ramp's rate. Such a stop
  needs more settle rounds. No top-level test runs this case.
* Settle corrects the write codes only after its last round, and a restart's
  settle under grants every 8,000 clocks takes about 146,000 clocks, so a
  write drift that runs on through such a restart carries the write centres
  away from codes that do not move meanwhile. Under the tracking ramp the
  write codes of ``track_restart_ramp_grid`` lie 35 to 37 steps off over the
  stop and that settle, beyond every eye of the envelope, and the read codes
  up to 9.5 steps off. The test checks the eyes from the restart's hand-off
  on, as the specification asks.
* The first oscillator count after a baseline, when it comes less than
  65,535 clocks later, turns any shift since the baseline into rate, so a
  static shift of 4 steps moves rank 1's write codes 5 steps in
  ``settle_offset``.
* A count read through a lane outside its eye passes ``OSC_BOUND`` in most
  cases, and in settle its target is applied in full.
* ``bash .ci/run`` misses its budget of 150 CPU-minutes. The last run, on
  a clean clone of the present design with 8 cores, an empty compiler cache
  and an empty home and nothing else running, printed 158 passed and 0
  failed and took 25 minutes 43 seconds and 156 CPU-minutes (user plus
  system). The top-level simulations take about 77 of those minutes, the
  longest ``track_restart_ramp_grid`` with 4. An earlier design, whose
  tests took about 14 CPU-minutes less, took 132 CPU-minutes in the same
  kind of run, and the rest of the growth has not been traced. It has not
  been run on 2 cores, where it needs at least 78 minutes.
* A stop of tracking behind a ``CTRL.APPLY`` request that is never granted is
  checked at the top level by ``stop_apply_withheld`` with the test's own
  timing of the grants, and in the update and sequencer unit testbenches.
* The pass of gly_trk_pi selects a (rank, group) for the vote counter's
  read port from the rank enables of the configuration port, without a
  flop between, and that select drives the restart multiplexer of every
  collection. The unit's layout meets it with 1,000 ps of the period given
  to the neighbour, and the whole top times it at the floorplan stage
  only. The settle abort from the sequencer reaches the tracking state
  machine in the same way.
* ``track_start_no_settle_votes`` can only catch collections that survive
  an initialisation when they also survive the change of code at the end
  of the read eye, which clears them as well. The unit testbench checks the
  clear at the initialisation alone (``init_votes``).
* ``track_osc_reject_ramp`` checks the write error against the tracking
  target, which a gap taken from the rejected measurement misses by only
  about a quarter step, so it catches a rejected count that is applied or
  kept, and the unit testbench checks the gap (``osc_gap``).
* In the tracking tests a code is in its eye while it lies within half the
  eye width of the centre, except in the oscillator read check, which also
  takes the jitter off. The tracking tests run the loop settings of the
  specification's table from register reset values for three steps of
  jitter and do not read them back. ``settle_ramp_grid`` reads the write
  references after hand-off, so its printed hand-off write figure is taken
  against the channel's centre.
