Gully-PHY design description
============================

The block is split into eight units that talk through SystemVerilog
interfaces with modports. The top level (``gly_top``) has flat ports only,
instantiates the units and the interfaces, and slices the active code arrays
into the coarse and fine output ports. Everything runs on ``clk`` with the
synchronous reset ``rst_n``.

Units
-----

==========  ====================================================================
Unit        Contents
==========  ====================================================================
gly_regs    APB4 slave, control and status, interrupts, step program, command
            table, lane pattern registers, step parameters, results and
            eye-map memories behind ``gly_ram_sp``, code readback, firmware
            shadow writes
gly_seq     program runner per rank, the per-position loop of every sweep,
            the latency step, windows in training, step timeout, abort,
            cleanup with its own bound (job port and cleanup in
            ``gly_seq_run``), settle, tracking hand-off and restart
            (``gly_seq_settle``), status events (``gly_seq_evt``)
gly_cmd     the only master of the command port, job control, the ledger of
            outstanding reads, the clock counter, command-table jobs and
            training traffic with the prefetch stage (``gly_cmd_gen``), the
            issue stage with ``WAIT`` spacing, the open row, the precharge of
            a stop and per-lane PRBS15 write data (``gly_cmd_issue``)
gly_cmp     retire of every ledger entry at its due beat, three-stage compare
            pipeline, replay generators, latency evaluation, DQS window and
            mode-register capture
gly_eye     read eye at the nominal Vref, the Vref walk with the scan of lanes
            closed at the nominal point, per-group Vref choice, write eye
gly_lvl     write leveling and receive-enable training
gly_trk     early/late votes, the read loop (phase and rate per lane,
            extrapolated targets), the oscillator write loop (rate per group,
            extrapolated targets, plausibility check), settle
gly_upd     shadow and active code arrays, the update handshake, tracking
            limits, clamp
==========  ====================================================================

Internal interfaces
-------------------

==============  =====================  =========================================
Interface       Producer to consumer   Carries
==============  =====================  =========================================
gly_cfg_if      regs to all            every configuration field, start, abort
                                       and apply pulses
gly_evt_if      all to regs            status, events, result and map writes,
                                       latency result, captured MRR values
gly_code_if     upd to all             active arrays, dirty flags, command
                                       hold
gly_shw_if      engines to upd         one (rank, group) shadow write per
                                       handshake, per-lane mask, signed value,
                                       step limit
gly_win_if      seq to upd             window request, tracking mode,
                                       withdrawal, pause, busy, done
gly_job_if      seq and trk to cmd     job request and progress, stop
gly_ldg_if      cmd to cmp             ledger head, pop, clock counter
gly_cres_if     cmp to engines         pass error counts, DQS windows, MRR
                                       values, idle
gly_lat_if      seq to cmp             latency phase, clear, finish, result
gly_step_if     seq to eye and lvl     step start, position request and answer,
                                       abort, group failures
gly_trk_if      seq to trk             settle, baseline, tracking control
==============  =====================  =========================================

An interface member is driven in one module only. A module that passes its
modport on to a child leaves all outputs of that modport to the child,
because the synthesis front end keeps the hierarchy and counts each output of
a modport port as a driver of the child instance. The CTRL bits (start,
abort, apply, tracking and settle enables, rank enables) are therefore
registered in ``gly_regs`` and driven onto ``gly_cfg_if`` in
``gly_regs_cfg``.

A shadow write (``gly_shw_if``) names a code kind, a rank, a group and a
per-lane mask. For lane codes element ``i`` is lane ``group * GROUP_BITS + i``.
For the per-group kinds only element 0 counts. The value is two's complement
with a bit of headroom on either side, so a value outside the code range is
clamped by ``gly_upd`` and flagged. The limit bit is stored with every code
that the write sets and applies that code at most two fine steps per window.
Only ``gly_trk`` sets it, for the writes of its tracking passes.

``gly_upd`` takes one shadow write per cycle, in fixed priority: ``gly_seq``
first, then the firmware port of ``gly_regs``, ``gly_eye``, ``gly_lvl`` and
``gly_trk``. Firmware writes only while no step runs, so a code-window write
is taken in the cycle it is presented, and it could wait for one burst of the
latency step (one item per group) at most.

The window port (``gly_win_if``) works as follows. A master holds ``req``
while it wants its pending codes applied. ``gly_upd`` raises ``phyupd_req``
when something is pending, applies, and pulses ``done`` when the window ends
or is withdrawn. When ``req`` is held and nothing is pending it pulses ``done``
without a window. ``dirty_any`` in ``gly_code_if`` is conservative: it also
covers a shadow write that has been accepted but is not yet in the dirty
flags. A master therefore checks ``dirty_any`` after every ``done`` and asks
again while it is 1. ``withdraw`` is held by ``gly_seq`` during cleanup. While
it is 1 no request is raised, and one that is not acknowledged is dropped,
including the request of a pending ``CTRL.APPLY``. The command hold falls
with a withdrawn request, so the commands of cleanup can go out.

``pause`` is held by ``gly_seq`` while tracking stops, from the clock in which
``tracking`` falls until the stop has completed. It drops and holds off
requests like ``withdraw``, except that an acknowledged window runs on to its
end by the window rules. The same holds for a tracking window that was
acknowledged when ``tracking`` fell. A window counts as acknowledged from the
first clock in which ``phyupd_ack`` meets ``phyupd_req``. A firmware request
that the controller never grants therefore cannot hold the commands of the
last tracking job, and it is raised again when ``pause`` falls.

The step port (``gly_step_if``) is the same for both engines. The sequencer
pulses ``start`` with the step kind and rank. Then, while the engine is not
busy, it pulses ``pos_req``, and the engine answers with one pulse: either
``pos_ready`` with the job to run, once the shadow writes of the next position
have been accepted, or ``done`` with the step status. The engine reads the
results of the job directly from ``gly_cres_if`` and stays busy until it has
used them. ``abort`` makes the engine write its snapshot back and pulse
``done``. The sequencer sends it only to an engine that has not yet pulsed
``done``, so a step that is stopped after its body keeps its final codes.

The sequencer ends a job once the command unit has pulsed ``done`` and the
compare unit reports ``idle``. The busy and idle answers of the other units
can trail the pulse that causes them by up to two clocks, so the sequencer
samples them only once two clocks have passed since it entered its state,
started an engine or saw a job's ``done``.

Main path
---------

One sweep position of the read eye goes through the units as follows.

1. ``gly_eye`` writes the position's codes into the shadow array, one
   (rank, group) per cycle, and pulses ``pos_ready``.
2. ``gly_seq`` holds the window request until ``gly_upd`` reports that
   nothing of the step is pending. ``gly_upd`` applies one (rank, group) per
   cycle while ``phyupd_ack`` is high, with the acknowledge gating the active
   write enable directly.
3. ``gly_seq`` starts a read job. ``gly_cmd`` issues the passes at one command
   per cycle whenever ``cmd_ready`` is high, and pushes a ledger entry for every
   accepted read with its due clock and beat.
4. ``gly_cmp`` pops the head exactly at ``due_clk + RETIRE_LAG`` (3 clocks),
   when its input history holds the three clocks that the burst can span. It
   aligns the 16 beats, XORs them with the replayed pattern, counts errors per
   lane and accumulates them over the pass.
5. At the last read of each pass the per-lane counts go to ``gly_eye``, which
   takes the majority over the passes and updates each lane's widest run.

Read loop
---------

The read loop in ``gly_trk_pi`` visits one lane per cycle. A visit reads the
lane's phase and settle sum from two ``gly_ram_sp`` banks and its group's rate
from registers, and takes the group's votes from ``gly_trk_vote`` together
with the codes that they were counted under. The rate
advance over the pass interval, the rate times the age of the votes and the
vote difference times ``DET_GAIN`` are three multiplies in one stage, and
the saturation test of the collection (``8 |D| >= 7 T``) is made beside them.
In a settle pass the same stage moves the code of a saturated lane toward
its votes by what the detector's range falls short of two steps, as the start
of the measurement. The next
stage forms the prediction and the measurement, the one after it the
innovation, which it sets to 0 when a saturated lane points back from its
bound, and the phase update and the write-back follow in the fifth. The
write always meets the other bank, because groups start an even number of
cycles into the pass and lanes alternate banks.

After the last lane of a group the group stages take over: the innovation
sum times the reciprocal of the full-lane count, the new rate, the rate times
the lead, and the rounding of the four or eight targets, one stage each. The
group's targets then go to a four-entry queue, whose space a group reserves
when its visit starts, so the pipeline never stalls. Each entry carries the
step limit of the pass that wrote it. ``gly_trk`` adds half the pass interval
to ``LEAD`` in a register, so the lead multiply sees one 16-bit operand. In
the settle rounds that hold the rates a second register takes the smaller of
that sum and the clocks since the previous pass.
The loop settings (the shifts, ``DET_GAIN``, ``DIR_MIN``, the vote counts,
the settle check and bound, ``WR_GAIN``, ``LEAD`` and ``OSC_BOUND``) reach
both loops through a copy in ``gly_trk`` flops, one clock behind the
registers. The registers refuse writes while a step runs or tracking is on,
so the copy is exact, and the loop arithmetic starts from a flop rather than
from a port.

``gly_trk_vote`` counts votes per (rank, lane) in two stages (popcount, then
accumulate) and stops adding once a collection is full. It keeps the clock of
the collection's middle and restarts a lane whose active code changes, so a
collection never mixes two codes. A visit restarts only full lanes. The code
handed to a visit is the one registered in the clock before, because a code
that changes in the clock of the visit restarts the lane only after its old
collection has been read.

Settle
------

``gly_trk`` runs the settle rounds. It requests vote jobs one rank at a time,
counts the reads of the round, waits for the compare to drain and starts a
settle pass, then leaves the window to the sequencer. The round counter
selects the rounds that hold the rates, the round that clears the rates, the
round that clears the settle sum and the round that checks it. A round that
holds the rates leads its targets by the clocks since the previous pass,
because its next round reads them about that long after the pass, whether the
grants are prompt or on a grid. The rounds that learn the rates take the
tracking lead. After the rounds, once each oscillator set has been read (or
once the last round's window has passed when no rank has a baseline), the
same state machine requests the vote jobs of one more round, and at its end
starts a pass without the settle flag, so that pass takes the votes by
tracking rules and the read targets applied at the oscillator window rest on
a fresh measurement. Those passes take the tracking lead that the first
tracking window needs. The round counter stays at its limit through them, so
they neither hold nor clear the rates nor touch the settle sums. Tracking
then starts from the loop state as settle left it.

A restart initialises the read loop as the settle of a program does, with
every phase at its active code, but keeps every rate for the rounds that hold
the rates, and those rounds lead their targets along it. Under a ramp that
runs on through the stop with a round per grant on the 8,000-clock grid,
those rounds last 32,000 clocks, and without the rate the codes would fall
some eight steps behind, past the detector's range. The round that clears
the rates drops a rate that a drift which stopped during the stop no longer
has, which rounds under prompt grants could not learn away. ``gly_trk_osc``
clears its rates and marks every rank so that its next count only sets the
last count. A count that sets only the last count, after a restart or after
a gap of 65,535 clocks, marks its rank so that the next count learns the rate
with a shift set by ``LEAD`` and the rank's settle targets take the lead (see
"Write loop budget"). ``gly_trk`` takes an initialisation as a restart when
one has already run since the last program start.

``gly_trk_osc`` times each count from the measurement that gave the group
its last count. It keeps the clocks since each rank's last measurement and,
per group, the age that a rejected count leaves the group's last count, and
adds the two as the group enters the correction pipeline. The shift of the
rate update follows from that sum in the next stage. It is ``KI_SHIFT`` up to ``2^KI_SHIFT`` clocks and the
next power of two at or above the gap after that, so a long gap between two
counts never corrects more than the rate error that they show. For the count
that follows one without a rate, the power of two at or above ``LEAD`` takes
the place of ``KI_SHIFT``. That exponent is registered from the setting, so
the shift of a group is still one priority encoder on its elapsed time.
A true divide by the gap would be exact but is not allowed on signals.

Read loop budget
----------------

The budget is taken for the tracking ramp of one step per 4,000 clocks,
grants on a fixed grid of 8,000 clocks, jitter spread evenly over three steps
and drawn once per lane and burst, and 0.04 reads per clock per rank, with
the settings of "Read loop" in the interface specification (``INTERVAL``
1024, ``VOTES`` 8, ``KP_SHIFT`` 1, ``KR_SHIFT`` 7, ``DET_GAIN`` 48,
``DIR_MIN`` 4, ``LEAD`` 8,000).

A read gives about eight transitions per lane, and every vote of one burst
comes from the same jitter draw, so a collection of 256 votes holds about 32
independent draws and takes about 800 clocks, which leaves every lane full at
nearly every pass. Each draw tells on which side of the code the jittered
edge fell, which gives a measurement with a sigma of ``3 / sqrt(32)``, 0.53
step. The phase takes half the innovation (``KP_SHIFT`` 1), which leaves
about 0.31 step of phase noise, and the group rate averages the innovations
of its four or eight lanes.

The worst case is a ramp that starts just after a window. By the next window
the centre has moved two steps, and a code that this window does not move by
two keeps the shortfall for good. A code rests on the code nearest its phase,
up to half a step either side of its centre, so a code that rests below the
centre of a rising ramp needs a target two steps above it. That holds while
the sum below stays under one step.

=============================================  =======
Term at the first window after the ramp start  Steps
=============================================  =======
offset of the code before the ramp             0.50
phase lag at the apply, with the target's age  0.51
rounding of the target                         -0.50
three sigma of phase noise                     0.95
lead from the rate estimate                    -0.72
sum                                            0.74
=============================================  =======

The rounding is the mean gain of the rounding toward the rate, which is half
a step once the lead passes ``DIR_MIN`` (a quarter step). The sum closes,
but the noise term is three sigma of a normal spread and the offset before
the ramp is its worst case, so the lanes in the tail of both still take one
step at that window and keep an offset below -1. The budget therefore does
not hold for every lane, and the loop does not meet the tracking target with
certainty.

The figures come from ``scripts/read_loop_budget.py``, which runs the loop of
the specification in floating point over a statistical copy of the channel
(one jitter draw per lane and burst, about eight transitions per burst, reads
at random times) and the update engine's two-step limit, for groups of four
lanes. The lag, lead and rounding are means over the lanes at the first
window after a ramp that starts up to 48 clocks after a grant, and the noise
is that of the phase over the quiet clocks before the ramp. Over 24 ramps
(four start phases against the grid, both directions and three positions of
the centre between two codes) it misses the tracking target on 46 of 1,920
lanes (2.4 %), with a worst error of 3.50 steps. The other settings tried
miss on more lanes:

===========================================  ======
Change from the settings above               Misses
===========================================  ======
``VOTES`` 9, ``DIR_MIN`` 8                   173
``VOTES`` 9                                  136
``VOTES`` 9, ``KR_SHIFT`` 6                  178
``VOTES`` 9, ``DIR_MIN`` 2                   169
``VOTES`` 7                                  110
``KP_SHIFT`` 0                               122
===========================================  ======

A grant that comes ``d`` clocks after its 8,000-clock slot costs ``d / 4,000``
steps that are never recovered, so the budget assumes a controller that
grants on a fixed grid.

Saturated collections
~~~~~~~~~~~~~~~~~~~~~

The detector's range is ``DET_GAIN / 16`` steps, the channel's peak jitter
``J``. In tracking the lead of one grant interval puts a code about 2.1 steps
ahead of the centre under the tracking ramp, which is beyond that range when
``J`` is 1, so such a code reads saturated on the late side. Its measurement
``A - J`` still lies above the phase, and an innovation taken at face value
would push the phase and the rate further ahead in every pass. The one-sided
rule drops that innovation and keeps the one that points past the bound,
which is what a lane far from its centre needs in order to be pulled in.

A settle target is read by the next round, so a round that holds the rates
leads by the clocks since the previous pass, and a phase that the kept rate
carries along its centre reads a code near it, saturated only when the phase
is off by more than ``J``. On the grid the tracking lead of the later rounds
is about one round as well. On the
8,000-clock grid the ramp moves two steps a round. A settle of a program, and
every settle after its round that clears the rates, starts the rate from 0
against that drift, and a centre taken at the bound corrects the phase by
``J / 2`` a round. With ``J`` of 1 the phase falls several steps behind
before the rate catches up, and the rate then overshoots and carries the
codes as far ahead. Settle therefore takes a saturated centre at least two
steps from the code, the drift of a round on the grid, which corrects the
phase by at least one step a round, and the twelve rounds that learn the rate
then learn the ramp's (see the table). A detector of two steps or more keeps
its bound. On a channel with less jitter than ``DET_GAIN / 16`` steps a
collection can saturate next to its centre, and the round then moves the
phase by a step or more, so ``DET_GAIN`` should not be set above the
channel's jitter.

``scripts/read_loop_budget.py --settle`` runs 16 settle rounds of the same
arithmetic under the rising ramp, each applied in full at its window. A round
reads for 600 clocks after its window, and its window follows the pass at
once with prompt grants, or comes at the next slot with grants every 8,000
clocks. Two passes of tracking rules follow the rounds, one after each
oscillator set, each on the votes of 600 clocks of reads after the window
before it and applied in full at its own window. A settle of a program starts
with the rate at 0 and its codes at the centre or four steps off. A restart
starts with each phase at its code and with the ramp's rate, which tracking
had before the stop, and its codes lie two steps ahead of the centre, the
lead that they had at the stop, less the drift during the stop. The drift
either stopped with tracking or runs on through a short stop or one of
65,535 clocks (the codes then start 14.4 steps behind). The figures are the
mean offset of the codes at hand-off from the centre that the last pass
aimed at, and the rate against the ramp.

=========================================  ======  ============  ============
Case                                       Grants  1 step        3 steps
=========================================  ======  ============  ============
settle, codes at the centre                prompt  -0.73, 0.49   -0.75, 0.50
settle, codes at the centre                grid    +0.55, 1.00   +0.46, 0.99
settle, codes four steps off               prompt  -0.69, 0.46   -0.68, 0.50
settle, codes four steps off               grid    +0.72, 1.05   +0.53, 1.00
restart, drift stopped                     prompt  +0.00, -0.02  -0.09, -0.05
restart, drift stopped                     grid    +0.00, -0.01  +0.00, -0.01
restart under the ramp                     prompt  -0.69, 0.46   -0.84, 0.46
restart under the ramp                     grid    +0.72, 1.05   +0.53, 0.99
restart after 65,535 clocks of ramp        prompt  +2.47, 2.15   +2.73, 1.75
restart after 65,535 clocks of ramp        grid    +7.90, 1.36   +0.27, 0.97
=========================================  ======  ============  ============

Under prompt grants 16 rounds learn about half of a ramp's rate and tracking
learns the rest, while 16 rounds on the 8,000-clock grid learn all of it, on a
channel of one step as on one of three. A restart over which the drift stopped
hands over at the centre. The codes of a restart after 65,535 clocks of ramp
start 14 steps behind. With three steps of jitter a saturated round moves a
phase by 1.5 steps. On the grid the rounds close that offset, and under prompt
grants the rate overshoots to 1.7 times the ramp's. With one step the four
rounds that hold the rate close four steps of it, and the rounds that learn
the rate take the rest for drift, as "Settle step" in the interface
specification states, so such a channel needs more rounds for a stop that
long. Without the one-sided rule, with saturated collections taken at face
value, a settle of a one-step channel under the ramp on the grid hands its
codes over 5.7 steps ahead from four steps off and 9.3 from the centre. The
tracking passes keep the bound where it is. At one step with ``DET_GAIN`` 16
the tracking model misses 3 steps on no lane (worst 3.00), against 4 lanes
(worst 3.49) with innovations of both signs.

Tracking moves a code two steps a window, the drift of a grant interval, so
a code that the hand-off window leaves more than one step behind the centre
lies more than three steps behind before every later window.
``scripts/read_loop_budget.py --handoff 2000`` runs 2,000 restarts of 160
lanes under the ramp on the grid, with codes that start 6 steps behind to 1
ahead, centres anywhere between two codes and a rate before the stop of 0.85
to 1 times the ramp's, and counts the restarts that leave such a code. The
spread of the hand-off codes is that of the phase at the last measurement
plus the rate's error over the clocks from that measurement to the window
after the next.

==========================================  ===============  ===============
Passes after the rounds                     1 step           3 steps
==========================================  ===============  ===============
on reads of their own                       +0.84 (sd 0.31)  +0.74 (sd 0.45)
                                            0 of 2,000       6 of 2,000
carried on the rate (``--blind-tail``)      +0.56 (sd 0.41)  +0.72 (sd 0.53)
                                            9 of 2,000       106 of 2,000
==========================================  ===============  ===============

The figures are the mean offset of the codes from the centre at the hand-off
window, its standard deviation, and the restarts with a code over one step
behind (none has one over three steps ahead). Carried on the rate over the
two measurement sets, every hand-off code takes the rate's error over 16,000
more clocks, and one restart in 19 on a channel of three steps leaves a code
that tracking keeps over three steps behind. Read after each set, the codes
rest on a measurement one window old, as after the last round.

Write loop budget
-----------------

The write loop takes its phase straight from the oscillator count, which the
channel model moves by four counts per fine step of write drift and rounds to
whole counts. There is no phase filter, so the phase error is the count's
rounding (an eighth of a step) plus the drift over the count's age that the
rate does not yet cover. The rate is a first-order loop on the count's
innovation. With ``KI_SHIFT`` 14 and a count every 2,000 clocks each count
removes about an eighth of the rate error, and a rate of 2^-12 count per clock
(about a quarter of the tracking ramp) turns the target's rounding toward the
drift.

The worst case for the lead is a ramp of one step per 4,000 clocks that starts
just after a window. By the next window the centre has moved two steps, and a
code that the window does not move by two keeps its shortfall for good. The
target rounds toward the drift, so it asks for two steps as long as the terms
below stay under one step. The figures hold for ``PERIOD`` 2,000, ``WAIT`` 200,
two ranks, ``LEAD`` 8,000, ``TRK_GAIN`` 64 and grants on a fixed grid of
8,000 clocks.

==========================================  =========  ================================
Term                                        Steps      Origin
==========================================  =========  ================================
offset of the code before the ramp          0.63       half a count (0.13) and the
                                                       rounding of a target at rest
                                                       (0.5)
phase lag at the apply, age included        0.12       a count up to 2,500 clocks old,
                                                       extrapolated by the rate known
                                                       at the window
rounding of the target                      0          toward the drift
phase noise, three sigma                    0          none beyond the count's rounding
lead from the rate estimate                 0 or more
sum                                         0.75       under one step
==========================================  =========  ================================

The code then sits at most 0.63 steps behind the centre after that window and
keeps that offset, so the write error stays within 2.63 steps, and a grant
that comes 64 clocks late adds 0.02. A ramp that starts at any other moment
finds a code that a window has already moved toward a target with some rate
in it, which leaves a smaller offset.

A settle target is applied in full by a training window, so its lead is the
wait for that window, which the interval between settle's last two window
waits predicts (``S`` in the specification). Under grants on the grid the
settle rounds follow the grid, the interval is one grant interval, and ``S``
is the full ``LEAD``. The hand-off code then lies near its centre at the
window that applies it, and the first tracking window moves it by two steps
like any other. Under prompt grants the interval is one round of some hundred
clocks, so the lead is small.

A restart clears the rate, and the first count of each rank after it only
sets the last count. When the drift stopped with tracking, the counts of
settle agree with those before the stop and the codes hand over at their
centres. The first settle count of a program is taken the same way when it
comes 65,535 clocks or more after the rank's baseline, which 16 rounds on the
8,000-clock grid always give. A ramp that is under way is then learned from
the two counts of settle, which are one window apart. With the gain of
``KI_SHIFT`` they would give ``dt / 2^KI_SHIFT`` of the rate, about half of it
on the grid, and the last settle target would fall about one step short of
its lead. A tracking window on the grid moves a code by no more than the two
steps that the ramp adds in the meantime, so the code would keep that step
for good. The count after one without a rate therefore takes the smallest
shift ``s`` with both ``dt`` and ``LEAD`` at most ``2^s``. Firmware sets
``LEAD`` to about one grant interval, and on the grid the two counts lie one
grant interval apart, so the count learns nearly the whole rate (8,000 of
8,192 on the 8,000-clock grid). A count that is one off changes a target by
about one count at most. Under prompt grants the two counts are some 850
clocks apart and the count learns about a tenth of the rate, which the short
settle lead does not need.

The same count marks the rank's rate as free of any step since the baseline,
so the second settle target is led by ``S``. Without that lead the hand-off
target of a program's settle on the grid waits a whole grant interval for its
window and is applied about two steps behind the centre, where tracking
windows of two steps hold it. With it the codes hand over as close to their
centres as in tracking. A rank whose first settle count comes less than
65,535 clocks after its baseline learns its rate from the step since the
baseline and takes no lead. Under prompt grants its window follows the count
closely, so little is lost.

``scripts/write_loop_budget.py`` runs the loop's arithmetic as gly_trk_osc
computes it, over 64 ramp start phases against the grid, eight sub-step
offsets of the centre and both directions of the ramp. Besides the settings
above, two program cases take the baseline where the ramp starts and the
first settle measurement at the first grant 128,000 clocks later. Two
restart cases track for 60,000 clocks under the ramp, stop, and take the
first settle measurement at the first grant 146,000 clocks later, with the
ramp running on (the settle of ``track_restart_slow`` under grants on the
grid). In these four cases each settle measurement is applied at the next
grant, on the grid or 300 clocks later, with a window interval of 8,000 or
800 clocks. The last case tracks for 40,000 clocks under the ramp, which
stops with tracking, and restarts 40,000 to 70,000 clocks later with prompt
grants (a window every 1,000 clocks in tracking). Its error is taken over the
30,000 clocks after the hand-off. The run gives:

==============================================  ==================  ==================
Case                                            Worst write error   With noise of one
                                                                    count either way
==============================================  ==================  ==================
ramp that starts in tracking                    2.61                2.84
program's settle under the ramp, grid grants    2.13                2.88
program's settle under the ramp, prompt grants  2.53                3.05
restart under the ramp, grid grants             2.13                2.82
restart under the ramp, prompt grants           2.53                3.03
restart after the drift stopped                 0.00                1.00
==============================================  ==================  ==================

Without noise the phase error at the first full window stays within 0.12
steps in tracking, 0.28 after a settle on the grid and 0.44 after a settle
under prompt grants. With noise it reaches 0.37, 0.55 and 0.69. The settles
under prompt grants with noise are the cases over the tracking target, by
0.05 and 0.03 steps, because their second settle count lies only a prompt
window after the first and learns about a tenth of the rate. The script
assumes counts read through lanes inside their eyes. A count read through a
lane outside its eye is noise that the check of ``OSC_BOUND`` may pass, and a
settle window applies its target in full.

Pipelining
----------

The clock period is 2.78 ns. The paths that would not fit are split as
follows.

* Compare: a three-clock input history, then align, XOR with popcount, and
  accumulate, each in its own stage.
* Update: the error class of every (rank, group) is kept in registers. It is
  recomputed in the cycle after a shadow write lands or a group is applied,
  by one calculator for each of the two ports, which reads the written entry
  (or the entry just applied, whose new codes are kept in a register) from
  the arrays. The pick is a masked priority encoder on those classes behind a
  round-robin pointer mask, and the selected group's next values are computed
  in the cycle after the pick.
* Command issue: the next command and the next PRBS15 burst are prepared one
  cycle ahead, so a command can be accepted every cycle. The precharge of a
  stop waits on the registered ledger count, not on the retire in flight.
  The command hold of ``gly_upd`` is a register that rises one cycle before
  a training or firmware request and stays up with it. The issue stage loads
  no new command and no stop precharge while it is 1, because a command that
  it loads is presented in the next cycle.
* Eye sweep: every lane has its own run tracker and scan stepper, and the
  per-group join, minimum and Vref choice take a pipeline stage each. The
  eye-map words that a late join makes stale are written again after the last
  point by a counter over points and groups, not by a search of the map
  memory.
* Code readback: the code window read is spread over the APB wait states.
* Read loop: one lane per cycle through five stages and one group every
  four or eight cycles through four more, as "Read loop" describes. No
  stage has two multiplies in series, and the lead sum is registered in
  ``gly_trk``.
* Write loop: one group per cycle through seven stages, with the rate
  advance, the lead and the gain each multiplied in a stage of their own.

No divide operator is used. Centres use an add and a shift, and register
addresses use shifts and small constant multiplies.
