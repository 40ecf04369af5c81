Known issues
============

This list holds every test that runs and fails, every target of the
requirements that is not met (with its best measured figure), every feature
that is not built yet, and every weakness found by reasoning or by a probe.
A failing test is listed as a bullet that starts with its name in literal
text followed by the word fails, and a surviving mutant as a bullet that
starts with ``Mutant row`` and its number followed by the word survives. The
test and mutant targets read these bullets, run the test or the mutant, and
report the failure without failing the run.

Failing tests
-------------

* ``track_target`` fails: under the ramp of one fine step per 4,000 clocks
  with grants every 8,000 clocks and three steps of jitter, after full
  training of both ranks, 3 lanes exceed the limit of 3 fine steps and the
  worst read error is 3.22 steps (write 1.58). A code handed over on its
  centre stays the drift of one grant interval behind its target after the
  first window, and a window moves a code by at most two steps.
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
* ``settle_no_drift`` fails: without a shift of the channel, settle moves six
  read codes by two steps (for example from 173 to 171), each of which
  started within one step of the channel's centre. Every code ends within one
  step of the centre at hand-off, but the test allows a code that starts that
  close to move by one step at most.

Surviving mutants
-----------------

These mutants are deliberate test bugs, applied to a copy of the tree.

* Mutant row 15 survives: it changes the reset value of the eye engine's
  finishing flag, which a step start writes before it is read. A
  SymbiYosys proof by k-induction at two ranks of 16 groups shows it
  equivalent, and ``make mutants`` runs that proof, but both waivers allowed
  are taken by rows 8 and 12.
* Mutant row 28 survives: it changes the reset value of the leveling engine's
  restore flag, which the halt drop writes before it is read. The yosys
  equivalence passes prove it equivalent at the default parameters, and
  ``make mutants`` runs that proof, but both waivers allowed are taken.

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
  jitter the best measured figure is 3.22 steps of read error
  (``track_target``, 3 lanes over). With one step of jitter the target is met
  at 2.59 steps (``track_target_low_jitter``). Settle now hands codes over
  within about 1.3 steps of their centres under the ramp, but a code handed
  over on its centre lags by the drift of one grant interval at the first
  window, and a window moves a code by at most two steps. This is the third
  attempt at the figure.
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
* The gate tests set ``LVL_CFG.STABLE`` to 3 against DQS jitter of three
  steps, one below the minimum that the specification states for the gate.
* The budget test's clock count did not change with the gate-read spacing,
  while ``gate_phase`` grew by about 6 %. The reason has not been found.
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
* A full ``make mutants`` builds the whole testbench once for each of its five
  top-level rows, which sets its run time.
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
* ``track_settle_write`` passes at exactly 3.00 steps, the limit, so its
  margin is nil. A restart of tracking through settle takes about 12,400
  clocks.
* ``track_fair`` bounds the wait of a pending group by the windows it takes,
  which holds only while the largest error class keeps its members. Groups
  that join that class ahead of a waiting group delay it legitimately, so the
  test's outcome follows the read targets. It failed with three of six read
  loop variants tried during development.
* The settle case of the tracking unit testbench checks the codes at hand-off
  only and prints the tracking error after it.
* In ``track_target`` some rank-1 groups keep their codes at the first
  tracking window after hand-off. A window that closes early while shadow
  writes are arriving is suspected but not confirmed.
* Mutant row 21 is caught only by the sequencer unit testbench, whose compare
  model lets ``idle`` trail a read by two clocks as the design allows.
  gly_cmp trails by one, so at the top level the fault only starts the next
  job two clocks earlier, which no top-level test checks.
* The sequencer unit testbench drives every step kind, settle, hand-off,
  restart, abort, timeout and stuck cleanup through models whose timing is
  its own. It does not check the DRAM's rows and training modes after a
  cleanup, and it runs no abort during a step's exit range.
* A firmware window requested by ``CTRL.APPLY`` stays requested until the
  controller grants it, and the cleanup of a program started meanwhile cannot
  withdraw it.
* The window type is taken when the request rises, so codes written while a
  firmware request is open are applied in a window of ``phyupd_type`` 2.
* ``RESULT`` status 3 (clamped) is specified but no step writes it.
* On a stop, gly_cmd presents the precharge of an open row without the WAIT
  of the entry before it and before that entry's reads are compared.
* The job port's accepted, accepted-kind and ledger-empty outputs feed no
  unit. A lint waiver covers them.
* gly_cmd holds about 610 lines of logic, past the split size of the coding
  rules.
* A restart of tracking while the controller grants only every 8,000 clocks
  does not settle under the tracking ramp of one step per 4,000 clocks.
  Settle needs a training window per round, its 16 rounds end without a quiet
  run, and read codes are about 30 steps behind when tracking resumes. The
  restart tests let the controller grant at once until the hand-off.
* Clearing ``CTRL.TRK_EN`` during the oscillator wait of a measurement ends
  the stop about six clocks later without the measurement's count reads. The
  specification does not say whether that measurement is a job in progress.
  Clearing it inside a tracking window ends the window about two clocks later
  with the acknowledge still high.
* After a restart of tracking the worst read error is 2.91 steps
  (``track_restart_drain``) and 2.93 steps (``abort_track``) against the
  limit of 3.
* The order checker (gly_chk_order) has been shown to fire only on a copy with
  its conditions inverted, not on a design fault. It takes the running step,
  ``BUSY``, ``TRACKING`` and the step-end pulse from the sequencer's status
  interface rather than from the ports, follows the read eye through its
  nominal point only, and checks no leveling or gate position.
* Each abort test of the six steps aborts once, at a point drawn from its
  seed, mostly on rank 1. ``abort_settle`` aborts settle only while a settle
  request waits for its grant.
* The layout report finds the ledger head as every flop loaded from the read
  pointer's next-value nets, because synthesis duplicates the pointer and only
  the copy drives the head. A buffer placed between those nets and the copy
  would hide it again. The report prints the number of flops it found.
* Yosys's slang front end stops at its unroll limit of 4,000 in gly_upd at the
  large corner of the tested range (four ranks of 20 groups of 8 bits), so
  that corner is linted and simulated but not synthesized.
