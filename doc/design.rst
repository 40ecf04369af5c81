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
gly_code_if     upd to all             active arrays, dirty flags
gly_shw_if      engines to upd         one (rank, group) shadow write per
                                       handshake, per-lane mask, signed value,
                                       step limit
gly_win_if      seq to upd             window request, tracking mode,
                                       withdrawal, busy, done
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
including the request of a pending ``CTRL.APPLY``.

The step port (``gly_step_if``) is the same for both engines. The sequencer
pulses ``start`` with the step kind and rank. Then, while the engine is not
busy, it pulses ``pos_req``, and the engine answers with one pulse: either
``pos_ready`` with the job to run, once the shadow writes of the next position
have been accepted, or ``done`` with the step status. The engine reads the
results of the job directly from ``gly_cres_if`` and stays busy until it has
used them. ``abort`` makes the engine write its snapshot back and pulse
``done``.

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

Settle
------

``gly_trk`` runs the settle rounds. It requests vote jobs one rank at a time
and counts the reads of the round, waits for the compare to drain, starts a
settle pass of the read loop and then leaves the window to the sequencer. The
read loop datapath in ``gly_trk_pi`` makes the lane decision, keeps the last
move of every (rank, lane) and whether it repeated the one before, and flags a
lane that travels. The round counter and the count of quiet rounds stay in
``gly_trk``. After the rounds a hand-off pass of the same datapath writes the
rounded phase of every lane, with the lead product forced to zero.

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
* Eye sweep: every lane has its own run tracker and scan stepper, and the
  per-group join, minimum and Vref choice take a pipeline stage each. The
  eye-map words that a late join makes stale are written again after the last
  point by a counter over points and groups, not by a search of the map
  memory.
* Code readback: the code window read is spread over the APB wait states.
* Read loop: one lane per cycle through seven stages. The rate times the
  elapsed clocks and the rate times the lead are multiplies of their own
  stages, and the lane state sits in two ``gly_ram_sp`` banks, written five
  clocks after it was read so that the write always meets the other bank.
* Write loop: one group per cycle through seven stages, with the rate
  advance, the lead and the gain each multiplied in a stage of their own.

No divide operator is used. Centres use an add and a shift, and register
addresses use shifts and small constant multiplies.
