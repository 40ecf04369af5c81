# Gully-PHY

Gully-PHY is the training and drift-tracking logic of a two-rank, 80-bit
DDR5-5760 RDIMM PHY. It runs on one 360 MHz clock, sees 16 beats of every DQ
lane per clock, and places every read and write sampler at the centre of its
eye. Firmware programs it over APB4, the block injects its own DRAM commands
into the controller, compares what comes back, and moves a timing or Vref code
only inside an update window that the controller grants.

```
            APB4                                   command injection
              |                                           ^
        +-----v-----+   cfg / events   +---------+  jobs  |
        | gly_regs  |<---------------->| gly_seq |----->+-+-------+
        +-----+-----+                  +----+----+      | gly_cmd |--- ledger ---+
              | fw shadow writes     step |  | window   +---------+              |
              |                   +-------+  +------+                  +---------v--+
              |            +------v--+ +---------+  |   read data ---->|  gly_cmp   |
              |            | gly_eye | | gly_lvl |  |                  +-----+------+
              |            +----+----+ +----+----+  |    pass counts,      |
              |                 |  shadow   |       |    DQS windows, MRR  |
              |            +----v-----------v-------v-+<--------------------+
              +----------->|         gly_upd          |<---- gly_trk <--- edge samples
                           |  shadow / active codes   |
                           +-----+--------------+-----+
                                 |              |
                        phyupd_req/ack     codes to the slices
```

## Features

- APB4 register block with the step program, the 32-entry command table,
  per-lane pattern settings, per-lane results and the narrowest-eye map behind
  RAM wrappers, code readback and firmware code writes.
- Step program for every enabled rank, with table, latency (eight read-code
  phases), write leveling, receive enable, read eye and write eye steps.
  Write leveling runs coarse, then fine with a stable-run edge filter.
  Receive enable searches for the full preamble pattern at two phases half
  a UI apart, in a window that opens a beat ahead of the preamble, over
  reads spaced so that each carries its preamble. A phase
  is taken only where every read agrees with the first over its match, the
  clean phase with the earlier edge is kept, and a fine edge search
  follows. The read eye sweeps a nominal Vref point and then walks the
  other points, where lanes closed at the nominal point are found by a
  quarter-UI scan, and chooses a Vref point per group.
- Step timeouts, abort, and a cleanup with its own bound that reports a
  stuck command port. Cleanup withdraws a window request that has not been
  acknowledged, firmware requests included, closes a row with the spacing of
  the command table once every read has been compared, runs again an exit
  range that was stopped before its last command was accepted, and restores
  the swept codes of a step whose body had not ended.
- Command issue at one command per cycle, training traffic, per-lane PRBS15
  write data with inversion, and a ledger of outstanding reads.
- Compare of 1,280 read bits per clock in a three-stage pipeline against the
  replayed DDR5 read training pattern (two 8-bit LFSRs) or PRBS15.
- Shadow and active arrays for all five code kinds, applied one (rank, group)
  per cycle inside granted windows, largest pending error first, with equal
  errors taken in turn. Error classes are stored and recomputed only where a
  shadow write lands or a group is applied. Every shadow code carries the
  step limit of the write that made it pending, so a tracking target moves
  at most two fine steps in a window of any type. No new command is
  presented while a training or firmware window is requested.
- Settle of all ranks together before hand-off: a fixed number of rounds of
  the tracking read loop at full slew, one training window each, then a
  check of every live lane's averaged innovation. Its phases and rates go on
  into tracking. A restart of tracking goes through settle again from the
  active codes. The read rates of tracking carry the phases and lead the
  codes only while the rounds acquire them, and the rates handed on are
  learned in settle's own rounds, because drift over the stop is unknown. A
  settle round takes a saturated lane's centre at least two steps from its
  code, so a one-step channel follows a drift of two steps a round. The
  passes that write the hand-off targets after the rounds take reads of
  their own. The write loop learns its rate from settle's two counts
  whenever the first gives none. Tracking started without settle
  initialises the loop and clears the collections.
- Read tracking from edge votes on the controller's traffic. A lane is
  measured once its collection holds a fixed power-of-two number of votes,
  with the votes' age in the prediction. The phase is kept per lane and the
  drift rate per group, from the mean innovation of its live lanes through a
  reciprocal table. Every target is rewritten at each pass interval, led
  about one grant interval ahead and rounded toward a clear rate.
- Write tracking from DQS-oscillator counts with a firmware gain and the same
  lead and rounding, implausible counts discarded and reported. At most two
  fine steps per code per window. A stop of tracking withdraws an
  unacknowledged firmware request and ends without a grant.
  The tracking target is met on the test's own channel and missed on most
  channels and ramp phases by up to 1.5 steps (see the results).

The known issues list names every feature not built yet, every failing test
and every missed target.

## Use

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` on the default build and every corner of the tested range, and slang |
| `make elab` | Yosys elaboration, flat and with the hierarchy kept, no latch, loop, undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of the five invariants on the proof build |
| `make test` | unit testbenches, the top-level test list, a full-training test in each of six corner builds and the restart and settle ramp tests in a one-rank build, every top-level run from random initial state |
| `make coverage` | line and branch coverage of the design and the test plan's cover points, from the data that `make test` writes, against 90% |
| `make mutants` | 30 one-line RTL faults, each applied to a copy of the tree and run against its catching test, or against its equivalence proof where one is named |
| `make synth` | ASAP7 synthesis of the default build, with floorplan-stage timing and the worst path |
| `make netlist` | synthesis of the layout build, reset from X in Icarus and the smoke test on the netlist |
| `make sweep-centring`, `make sweep-centring-field`, `make sweep-tracking`, `make sweep-scenarios` | centring and tracking runs over further channels and ramp phases, with a table of the figures (outside CI) |
| `make pnr` | OpenROAD flow of each of the eight units alone at the layout size (one rank of four groups of four bits), from one configuration and one SDC, then one report line per unit (`syn/check_pnr.sh`) |

The test command is `bash .ci/run`. It installs make, g++, Python, ccache
and Icarus where they are missing, and stops when Verilator, slang, Yosys,
SymbiYosys, eqy or a solver is missing. It then runs the make targets listed
in `CI_TARGETS` of the Makefile (lint, elab, formal, test, coverage and
mutants) and ends with its wall and CPU time and a count of passed and
failed checks. The sweeps, `make synth`, `make netlist` and
`make pnr` run outside it.

On four cores or more the targets run on two chains, one with test,
coverage and mutants and one with lint, elab and formal, with about one
process per core, and the longest top-level tests start first. Every
Verilator build compiles through `scripts/compile.sh` and ccache (cache in
`build/ccache`). Generated code that holds only test processes compiles at
`-O0`, in the top-level testbench and its corners also where Verilator has
put it into one output group with other code. The rest of the top-level
testbench compiles at `-O2`, the rest of a corner at `-O1`, and the unit
testbenches whose runs take seconds at `-O0` throughout.

## Measured results

Figures from one `bash .ci/run` on a clean clone of the design before its
last documentation changes (158 checks passed, 0 failed), except where the row says otherwise.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Read centres, 40 seeded channels, both ranks, full program | within 2 fine steps | worst 2.0 steps, no miss | `make test` (centring_0 to centring_9) |
| Write centres, same channels | within 3 fine steps | worst 2.0 steps, no miss | `make test` (centring_0 to centring_9) |
| Read and write centres on 40 further channels, with 16 Vref points and with 8 (point 5 nominal) | read within 2, write within 3 fine steps | worst 2.0 read and 2.0 write in 80 runs; the channel model puts every centre on a whole step, and channels with centres between steps have given 2.07 (missed, listed) | `make sweep-centring`, `make sweep-centring-field` |
| Full training at the corners of the tested range, 2 channels each | read within 2, write within 3 fine steps | worst 2 steps read and 2 write, no miss | `make test` (corner_*) |
| Full training, 2 ranks, 16 Vref points | at most 1,000,000 clocks | 466,993 clocks | `make test` (budget) |
| Gate training with a one-clock preamble and a toggling pattern, DQS edges at the phase-0 samples, 8 channels, 2 reads and 1 read | gate the programmed fraction before the preamble, or the group failed | 320 groups each, none off the preamble, none failed | `make test` (gate_short_preamble, gate_short_preamble_one_read) |
| Gate training over every preamble length, patterns that match again 1, 2 or 4 UI later, `READS`, `FRACTION` and `GAP` over their ranges, DQS offsets at the UI edges, both ranks, 36 channels | gate the programmed fraction before the preamble, or the group failed | 1,440 groups, none off the preamble, 45 failed (all with a 31-beat pattern, which the window does not hold at every offset) | `make test` (gate_probe_preambles, gate_probe_alias) |
| The same with `LATENCY` one beat above or below the round trip, and a glitch before the preamble, 20 channels | gate the programmed fraction before the preamble, or the group failed | none off and none failed with `LATENCY` off by a beat; with the glitch before the one-clock preamble and a pattern that ends inside the burst, 80 of 80 groups took the glitch, as the specification allows for such a pattern (missed, listed) | `make test` (gate_probe_latency) |
| A glitch before the one-clock and two-clock preambles with a pattern one beat past the burst, `LATENCY` a beat low, exact and a beat high, 16 channels | gate the programmed fraction before the preamble, or the group failed | 640 groups, none off the preamble, none failed, none took the glitch | `make test` (gate_probe_burst_end) |
| A glitch of 1 UI, 1 or 2 UI before the two-clock preamble, before about half of the bursts, a pattern one beat past the burst, 3 reads, 4 channels on the default build and 4 on the one-rank build | gate the programmed fraction before the preamble, or the group failed | 160 and 16 groups, none off the preamble, none failed | `make test` (gate_glitch_intermittent, corner_one_rank) |
| Tracking error, ramp of 1 step per 4,000 clocks, grants every 8,000, the test's channel | within 3 fine steps | 2.74 read and 1.74 write with three steps of jitter, 2.54 and 2.54 with one step, no lane over | `make test` (track_target, track_target_low_jitter) |
| Tracking error over 24 further channels, rising and falling ramps from a drawn phase against the grant grid | within 3 fine steps | read 2.38 to 4.47, over in 31 of 48 runs; write within (worst 2.80) (missed, listed) | `make sweep-tracking` (design before the restart change) |
| Tracking under ramps at four phases against the grant grid, a traffic gap, a late grant and uneven traffic | within 3 fine steps | ramps 2.45 to 4.05, traffic gap 3.50, late grant 3.75, uneven traffic 3.50 (missed, listed per test); over 6 further channels each: gap 2.50 to 3.50, late grant 2.75 to 3.75, uneven traffic 3.50, late ramps 2.45 to 4.00 (missed) | `make test` (track_ramp_*, track_traffic_gap, track_late_grant, track_traffic_mix), `make sweep-scenarios` |
| Restarts of tracking: under a running ramp (slow grants, and prompt grants), and after the drift came to rest over a stop of 45,000 and 65,000 clocks | within 3 fine steps after the restart, no code out of its eye | under the ramp 2.50 read and 1.51 write after the restart with slow grants (2.51 and 1.51 before its stop), 1.77 and 2.30 with prompt grants; after a rest 2.00 read and 0.00 write, settle reports settled, no code out of its eye | `make test` (track_restart_slow, track_stop, abort_track, track_restart_hold) |
| Restarts after 12 stops of 300 to 100,000 clocks, with the drift at rest, running on or reversed, prompt grants and grants every 8,000 clocks | within 3 fine steps after the restart, no code out of its eye | worst 3.03 read on one lane after a stop of 2,000 clocks under a falling drift and prompt grants (missed, listed), otherwise within 2.75 read, and 1.80 write; every settle reported settled, no code out of its eye | `make test` (track_restart_probe_short, track_restart_probe_long, track_restart_probe_reverse, track_restart_probe_grid) |
| Restarts under a ramp of one step per 4,000 clocks that runs on through the stop, grants every 8,000 clocks, stops of 5,000 to 30,000 clocks 40,000 to 48,000 clocks after the hand-off, 6 channels with the restart's settle on the grid and 4 with prompt grants during it | within 3 fine steps after the restart, no code out of its eye | on the grid 2.55 read and 2.05 write, with prompt settle grants 2.44 read and 2.05 write, settle reports settled, no code out of its eye after the hand-off | `make test` (track_restart_ramp_grid, track_restart_ramp_prompt) |
| The same restart on 3 channels of one step of jitter, and a program's settle under a ramp that starts with it on 3 channels each of one and three steps, grants every 8,000 clocks | within 3 fine steps from the hand-off (write codes from the first tracking window), no code out of its eye | restart 1.73 read and 1.73 write; settle 2.53 read and 1.54 write with three steps, 2.06 and 2.06 with one step; settle reports settled | `make test` (track_restart_ramp_grid_one_step, settle_ramp_grid, settle_ramp_grid_one_step) |
| The same five restart and settle ramp tests on the one-rank, four-group build, 2 channels each | as above | passed | `make test` (corner_one_rank_ramp) |
| Tracking started without settle after a program that ran settle, with the read centres moved 6 steps either way and retrained; without settle after a read eye; an oscillator count rejected in every group of a rank under the write ramp | codes within the tracking target from the first window, no code moved two steps off a centre it sat on, the reject reported and the write error within 3 fine steps | 2.00 read in each, write 2.01 before and after the reject | `make test` (track_start_after_settle, track_start_after_settle_mirror, track_start_no_settle_votes, track_osc_reject_ramp) |
| Abort in each of the six steps, early, in the middle and in the exit range, on both ranks, then a full rerun | outcome as specified, rerun on target | passed | `make test` (abort_table to abort_write_eye, abort_early, abort_middle, abort_exit) |
| Abort at every clock of a table step with an exit range, abort and timeout of settle among back-to-back reads, a table PRE with COL bits | exit range not sent again once run, no command after the stop, PRE not widened | passed | `make test` (abort_exit_range, settle_stop_reads, table_precharge) |
| Table commands with random values in every field that their type ignores, 24 rounds on both ranks | each command as its type specifies | 752 commands, passed | `make test` (table_fields) |
| Abort and step timeout at every clock of short programs and at chosen clocks of long ones, in each of the six steps and in settle, 2,742 stopped runs | outcome, cleanup and codes as specified | passed | `make test` (stop_probe_table to stop_probe_settle) |
| Exit ranges of seven shapes with the stop at every clock | range sent again exactly when it has not run to its end | passed, 669 stopped runs, 297 with the range sent again | `make test` (exit_range_probe) |
| Abort in settle, while its reads run and while its window applies | outcome as specified | passed | `make test` (abort_settle, abort_settle_traffic) |
| Invariants on the proof build | proved | 5 of 5 unbounded | `make formal` |
| Line and branch coverage of the design | at least 90% | 98.1% of lines, 99.4% of branches | `make coverage` |
| Cover points of the test plan | all reached | 11 of 11 (tests listed as failing are not asked for the every-test point) | `make coverage` |
| Mutants | every row killed or proved equivalent, at most two waived | 26 killed, 4 proved equivalent, 0 waived | `make mutants` |
| CI run, 8 cores | about 30 minutes, at most 150 CPU-minutes | 25 minutes 43 seconds, 156 CPU-minutes (user plus system), from an empty compiler cache with nothing else running (CPU budget missed, listed) | `bash .ci/run` |
| Cells, default build | | 496,869 cells, 11 fakeram7_256x32 macros, 68,301 um2 | `make synth` (synthesis report) |
| Clock, slow corner, floorplan stage, default build | 2.78 ns | +452 ps worst setup slack, 2.33 ns minimum period; phyupd_ack path +1,220 ps, ledger head +1,529 ps | `make synth` (floorplan report) |
| Routed layout of every unit alone at the layout size, with the port delays of the present constraints | every net routed, no router DRC violation, no negative slack at either corner | all eight met: 0 violations, 0 unrouted nets; slow corner setup +251 (gly_seq), +900 (gly_lvl), +238 (gly_cmd), +438 (gly_eye), +90 (gly_regs), +164 (gly_trk), +109 (gly_upd) and +62 ps (gly_cmp), hold +30, +34, +51, +66, +45, +35, +33 and +33 ps; fast corner setup +502, +1,347, +503, +596, +428, +1,014, +451 and +424 ps, hold +17, +21, +23, +18, +5, +10, +21 and +16 ps | `make pnr` |
| Cells, layout-size top | | 143,778 cells, 8 fakeram7_256x32 macros, 21,366 um2 | `make netlist` (synthesis step) |
| Netlist of the layout-size top from X | control outputs known after reset | passed, 65 clocks checked | `make netlist` |
| Smoke test on the netlist | passes | passed, read eye of rank 0 in 18,657 clocks, worst read-centre miss 1 fine step | `make netlist` |

The default build's synthesis and floorplan figures come from one
`make synth` run of the present design (95 minutes beside two layout jobs and the CI run).
The default build's timing was taken at the floorplan stage,
with ideal clocks and no wires. The layout runs unit by unit, because the
whole top at its smallest tested size (about 140,000 cells) needs more memory
in detailed routing than these machines have. Each unit is taken out of the
top elaborated at the layout size, so its ports have the widths of that size,
and its ports are constrained with separate minimum and maximum delays: 1,000
ps of the period for the neighbour, and the fast library flop's 32 ps
clock-to-output at the inputs and its 14 ps hold time at the outputs. A path
that crosses units is therefore timed per unit only.

## Documents

- doc/interface.rst: ports, slice timing model, update window, steps and
  registers.
- doc/design.rst: units, internal interfaces, main path and pipelining.
- doc/testbench.rst, doc/test_plan.rst and doc/verification_formal.rst: the
  testbench and its models, the tests, and the proofs.
- doc/design_review.rst: cases that made the plan or the design fail, their
  fixes and the tests that exercise them.
- doc/known_issues.rst: failing tests, missed targets, features not built.
- sw/gly_regs.h: the register header.
