Known issues
============

This list holds every test that runs and fails, every target of the
requirements that is not met (with its best measured figure), every feature
that is not built yet, and every weakness found by reasoning or by a probe.
A failing test is listed as a bullet that starts with its name in literal
text followed by the word fails. The test target reads these bullets, runs
the test, and reports the failure without failing the run.

Failing tests
-------------

* ``track_target`` fails: under the ramp of one fine step per 4,000 clocks
  with grants every 8,000 clocks and three steps of jitter, after full
  training of both ranks, 4 lanes exceed the limit of 3 fine steps and the
  worst read error is 3.56 steps (write 1.58). The worst read lane of rank 1
  froze at an offset of -1.57 steps after its first saturated window and
  that of rank 0 at -0.59. The window checker counts 106 codes, over 50
  windows, that moved less than two steps while their true target lay more
  than 2.75 steps away. A code handed over on its centre stays the drift of
  one grant interval behind its target after the first window, and a window
  moves a code by at most two steps. Before the changes to the gate settings
  of the tests and to the update engine the same test reached 3.22 steps
  with 3 lanes over.
* ``track_settle`` fails: read codes are within 1.26 steps of their centres at
  hand-off and within 2.86 steps over 40,000 clocks of tracking, but after the
  first tracking window every lane is more than one step (up to 2.87) from the
  centre ``TRK_PRED.LEAD`` clocks ahead. With 8,000 clocks from the last
  settle window to the first tracking window, only a code handed over between
  one and two steps ahead of its centre would pass both checks.
* ``track_stop`` fails: after the restart through settle, read codes are 2.94
  steps behind the centre ``TRK_PRED.LEAD`` clocks ahead after the first
  window (160 lanes), for the reason given for ``track_settle``. The tracking
  error then stays within 2.93 steps.
* ``track_ramp_handoff`` fails: of the four ramps that start at hand-off,
  200, 2,000, 4,000 and 7,800 clocks after a grant slot, the worst read
  errors are 3.00, 3.44, 4.05 and 3.00 steps. The first case also finds no
  tracking window at which to check the target's age.
* ``track_ramp_handoff_mirror`` fails: the same ramps with the directions
  swapped reach 4.00, 2.45, 4.05 and 2.99 steps.
* ``track_ramp_late`` fails: ramps that start after 100,000 quiet clocks of
  tracking reach 4.00, 3.45, 4.05 and 4.00 steps of read error at the four
  phases, with codes that move less than two steps toward a target three
  steps away.
* ``track_ramp_late_mirror`` fails: the same ramps with the directions
  swapped reach 4.00, 3.45, 4.05 and 4.00 steps.
* ``track_traffic_gap`` fails: while the controller's traffic stops for
  20,000 clocks the votes fall from about 300 to 8 per lane per 1,000
  clocks, the read loop's targets stop moving, and 59 codes take one step
  where two were due. The worst read error is 5.50 steps.
* ``track_restart_slow`` fails: a restart of tracking under the ramp with
  grants every 8,000 clocks hands over after 145,989 clocks, and the read
  and write codes are then 49.5 and 124.5 steps behind. Before the stop the
  worst read error is 3.50 steps.
* ``track_late_grant`` fails on the tracking target (read error 3.75 steps,
  7 lanes). Its own measure of a late grant holds: a slot granted 1,000
  clocks late costs 0.25 steps, which come back at the next slot of the
  grid, and a moved grid costs 0.25 steps once.
* ``track_traffic_mix`` fails: with 80 % of the controller's reads on rank 0
  and 20 % on rank 1 the worst read error under the ramp is 3.50 steps (9
  lanes), and rank 1's codes are off the centre by more than half a step in
  42 % of the quiet samples against 81 % for the busier rank 0.
* ``settle_offset`` fails: every write code of rank 1 ends settle one step
  below the test's prediction (for example 169 where 170 was expected from
  an oscillator step of -4). The test predicts the settle write step with a
  rate of 0, as the write loop worked before it kept its rate through settle
  and rounded toward the drift. The specification now adds the rate term and
  the directed rounding, and the test's prediction has not been brought to
  it. The read codes pass (within 1.00 step of the channel at hand-off).
* ``track_restart_drain`` fails: after the restart the worst read error is
  3.02 steps against the limit of 3, where it was 2.91 before the changes to
  the update engine, the command hold and the write loop. The read loop is
  unchanged and has no margin at this point.
* ``settle_no_drift`` fails: without a shift of the channel, settle moves six
  read codes by two steps (for example from 173 to 171), each of which
  started within one step of the channel's centre. Every code ends within one
  step of the centre at hand-off, but the test allows a code that starts that
  close to move by one step at most.

Features not built
------------------

* ``make pnr`` lays out the eight units one at a time, each at the layout
  size (one rank of four groups of four bits) from the one configuration and
  constraint file. Only gly_cmp (18,939 cells, no macro) has been laid out
  so far. It met setup and hold at the slow corner through clock-tree
  synthesis and global routing (+174 ps setup after global routing, no hold
  violation). Its detailed routing was stopped in the second iteration for
  lack of time, after the first had left 4,521 violations in 43 minutes with
  a peak of 7.0 GB. gly_cmd (14,857 cells) and gly_upd (10,656 cells, with the
  stored error classes) were synthesized but not laid out, and gly_regs,
  gly_seq, gly_eye, gly_lvl and gly_trk were not run. Routed timing at both
  corners, the router's DRC count and the check that every net is routed
  (syn/check_pnr.sh) are therefore measured for no unit, and the
  ``phyupd_ack`` and ledger-head paths have not been timed in a placed unit.
  On this machine, shared with other jobs, a unit of about 19,000 cells spent
  40 minutes in global routing, most of it in pin access, and 24 minutes in
  pin access again before the detailed router started.
* A unit has 3,900 to 5,200 port bits, most of them the configuration and
  code interfaces. Its pins are packed one track apart and its core is sized
  at 30 % utilization for their perimeter, so its global routing uses about
  11 % of the resources.
* The read loop starts afresh at every start of tracking. Over settle's eight
  quiet rounds a lane's drift rate is too rough to extrapolate. Seeded into
  tracking it made ``track_fair`` and ``track_settle_write`` fail, and used
  for a lead at hand-off it made ``track_target_low_jitter`` and
  ``track_clamp`` fail. A rate per rank from the net moves of all its lanes
  over the last four settle rounds, used both to seed tracking and to lead
  the hand-off codes, made ``settle_no_drift`` pass and kept every passing
  test passing, but ``track_target`` reached 3.26 steps with 8 lanes over and
  ``track_stop`` overshot to 3.98 steps, because the rates measured during
  settle came out about 1.6 times the ramp. It is not part of the design.

Missed targets
--------------

* Tracking error: the target is 3 fine steps. With three steps of channel
  jitter the best figure measured is 3.22 steps of read error
  (``track_target``, 3 lanes over), on the design before the changes to the
  update engine and to the gate settings of the tests. The current design
  reaches 3.56 steps (4 lanes over), with the worst read lanes frozen at
  -1.57 steps (rank 1) and -0.59 steps (rank 0) after their first saturated
  window. With one step of jitter the target is met at 2.58 steps
  (``track_target_low_jitter``), with the worst lanes frozen at -0.59. Ramps
  that start at other phases against the grant grid reach 3.4 to 4.05 steps
  (``track_ramp_handoff``, ``track_ramp_late`` and their mirrors). A code
  handed over on its centre lags by the drift of one grant interval at the
  first window, and a window moves a code by at most two steps. Three
  earlier loops missed the figure. A fourth, a read loop with vote
  collections of a fixed size, rates per group from the mean innovation,
  targets rewritten every 512 clocks and rounded toward the rate, and a
  settle of fixed rounds that hands its phases and rates to tracking,
  reached 3.55 steps (3 lanes over, all in the acquisition after hand-off)
  and made ``settle_offset``, ``abort_track`` and ``track_fair`` fail, so it
  is not part of the design. The reference model of that loop, closed over
  a statistical copy of the channel and swept over interval, vote count,
  gains, lead and a phase correction shared by the group, missed the target
  in at least 4 of 128 runs of one group at every setting tried (worst 3.4
  steps). The limit it runs into is the read detector's resolution inside
  one step, given below under the weaknesses.
* Clock: the default build meets 2.78 ns at the floorplan stage only, and no
  unit has routed timing yet. The earlier layout of the whole top at the
  layout size met setup and hold after clock-tree synthesis, and after global
  routing missed hold by up to 2.6 ps at two inputs of an oscillator baseline
  memory macro at the fast corner. A unit laid out alone is timed with 1,000
  ps of each period given to the neighbour at every port, so a path that
  crosses units is not timed as a whole.
* The synthesis figures of the default build were taken on the design before
  the last changes to the shadow-port priority of the update unit and to the
  end of an aborted settle. The unit figures come from the current design,
  and those of gly_upd from its version with stored error classes.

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
* Six line points and five branch points of the design are reached by no
  test, spread over gly_cmd, gly_eye, gly_lvl, gly_seq_settle, gly_trk and
  gly_upd, and listed by ``make coverage`` in build/coverage. One is the
  default arm of the hand-off state in gly_seq_settle, whose four states fill
  their two bits.
* Verilator 5.052 does not count an arm that leaves a function by return.
  Such arms in gly_regs_cfg, gly_lvl and gly_upd are excluded from coverage,
  so their coverage is not measured.
* The corner builds of the test target use four groups and train two
  channels each.
* The ``phyupd_ack`` input and the ledger head feed several thousand flop
  enables. After placement of the layout build their paths have 992 ps and
  895 ps of setup slack at the slow corner. In the default build they are
  timed at the floorplan stage only (+1,320 ps and +1,500 ps), without the
  wires of a placement.
* The result and eye-map memories use the 256 x 32 macro even where a word
  holds 16 bits.
* A code-window write can wait for one latency-step burst of the sequencer
  (one item per group) at the shadow port, which the refusal of the window
  while a step runs rules out in use.
* Under a ramp that runs through settle, the write loop starts tracking with
  a rate near zero, because the two settle counts of a rank are only a
  training window apart. The first tracking window can then apply a write
  target without lead. The loop arithmetic run by
  ``scripts/write_loop_budget.py`` leaves a code up to 0.82 steps behind after
  the first window that moves it by two, with a phase error there of up to
  0.45 steps, or 0.70 steps (over half a step) with oscillator noise of one
  count. The worst write error in that run is 2.82 steps.
* A restart of tracking through settle takes about 12,400 clocks when the
  controller grants at once.
* ``track_fair`` bounds the wait of a pending group by the windows it takes,
  which holds only while the largest error class keeps its members. Groups
  that join that class ahead of a waiting group delay it legitimately, so the
  test's outcome follows the read targets. It failed with three of six read
  loop variants tried during development.
* The settle case of the tracking unit testbench checks the codes at hand-off
  only and prints the tracking error after it.
* The read detector cannot resolve the centre inside one step. The channel
  draws one integer jitter value per lane and burst, so at a fixed code a
  lane's votes do not depend on where the centre lies between two codes. A
  lane at rest holds either of them, and its offset before a ramp lies
  anywhere between -1 and 1 step. With the two-step limit and grants every
  8,000 clocks a code that rests just under one step below its centre when a
  ramp starts reaches nearly 3 steps of error even when every later window
  moves it two steps, so the tracking target leaves no margin for it.
* A window with budget left waits for shadow writes that are on their way
  into the class registers. A stream of writes, at least one every second
  clock, to pairs that the window has not applied and that each leave their
  pair clean keeps the window open without applying anything. No source
  writes at that rate, and no test or proof bounds the window's length in
  clocks.
* On the netlist the shadow limit flags are not visible, so ``gly_chk_step``
  and ``gly_chk_carry`` do not check the two-step limit there.
* In ``track_target`` some rank-1 groups keep their codes at the first
  tracking window after hand-off. A window with budget left could end while a
  shadow write was still on its way into the class registers, which lag an
  accepted write by up to three clocks. That is fixed (see "Update window" in
  the interface specification). ``track_target`` still fails with the same
  figures after the fix (3 lanes over, worst read error 3.22 steps), and
  whether rank-1 groups still keep their codes at the first window has not
  been checked.
* Mutant row 21 is caught only by the sequencer unit testbench, whose compare
  model lets ``idle`` trail a read by two clocks as the design allows.
  gly_cmp trails by one, so at the top level the fault only starts the next
  job two clocks earlier, which no top-level test checks.
* The sequencer unit testbench drives every step kind, settle, hand-off,
  restart, abort, timeout and stuck cleanup through models whose timing is
  its own. It does not check the DRAM's rows and training modes after a
  cleanup, and it runs no abort during a step's exit range.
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
* A restart of tracking while the controller grants only every 8,000 clocks
  does not settle under the tracking ramp of one step per 4,000 clocks.
  Settle needs a training window per round, its 16 rounds end without a quiet
  run, and read codes are about 30 steps behind when tracking resumes. The
  restart tests let the controller grant at once until the hand-off.
* After a restart of tracking the worst read error is 2.93 steps
  (``abort_track``) against the limit of 3.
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
* Yosys's slang front end stops at its unroll limit of 4,000 in gly_upd at the
  large corner of the tested range (four ranks of 20 groups of 8 bits), so
  that corner is linted and simulated but not synthesized.
