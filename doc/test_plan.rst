Test plan
=========

Gully-PHY is tested at the top level by a directed SystemVerilog testbench.
The block runs against behavioural models of the DRAM, the channel with its
slices and the controller. Every expected value comes from a transaction-level
reference model or from the channel model's truth, never from the design. Seven
bound checkers carry the block's invariants as concurrent assertions and are
active in every test.

Every test is self-checking, runs on a fixed seed with controller backpressure
in at least part of the run, and ends with ``TEST <name> PASSED`` or
``TEST <name> FAILED``. Every test except ``smoke`` prints one summary line
(``SUMMARY <name>: ...``) before that line. A test fails when any check of its
own, any bound checker, any command stream check or the DRAM model's command
check fails. The DRAM model reports every command that breaks the controller's
timing (``act_to_rd``, ``pre_to_act``, read bursts on the bus), an ACT to an
open bank, a RD or WR to a closed bank, and an ACT, RD or MRR while the rank
is in a leveling mode (see "DRAM model" in the testbench description). Every
run starts from random initial state (``+verilator+rand+reset+2``) with a
Verilator seed of its own, drawn from the test name.

Running
-------

``make run-<name>`` builds the testbench and runs one test, and
``make test`` runs the whole list. A build by hand and the plusargs,
``+SEED`` and the watchdog's ``+MAX_CYCLES`` among them, are given in
"Building and running" in the testbench description.

Reference model
---------------

The reference model is the package ``gly_ref_pkg``. It is written from the
interface specification alone and predicts, per step, what the block must
produce.

Exact predictions are made wherever the rule is deterministic:

* the centre of a lane from its reported edges, ``(left + right + 1) >> 1``
* the Vref point of a group from the eye-map words that the block reports
  (widest narrowest eye, then the point nearer the nominal point, then the
  lower index), and the order in which Vref points are visited
* the latency that the alignment rule picks from a set of lane arrivals
* the write data of every training WR (per-lane PRBS15 from the lane's seed,
  advanced 16 states per WR of the pass, inverted where ``WR_INVERT`` is set)
* the DDR5 read pattern (two 8-bit LFSRs, per-lane selection and inversion)
* the commands of every step that ends normally: the entry and exit ranges
  against the command table, the oscillator measurement that ends every write
  eye, and the passes of every sweep position (command types, rank, bank,
  row, column sequence and pass count)
* the layout of the result and eye-map words
* the result of a gate step from the DQS windows of its reads at the ports:
  the clean phases and their offsets, the kept phase and its window of the
  fine search, the counted edge and the final receive-enable code or the
  group's failure

Tolerance predictions are made against the channel truth. A read centre
must lie within 2 fine steps and a write centre within 3 fine steps of the
true centre. The true read centre is taken at the latency that the block
uses, so a latency ``L`` that differs from the channel's ``L_true`` moves the
expected centre by ``(L_true - L) * 2^FINE_W`` fine steps. Every miss is
printed with its lane, rank, edges and expected centre.

The latency prediction bounds what the block can see. Each lane's arrival is
computed twice from the channel, once counting a phase only when every
jitter value keeps the code inside the eye and once when any jitter value
does. When both give the same latency the block must report it, otherwise it
must report one of the two.

The configuration that the model uses (traffic, ranges, Vref list, lane
patterns, command table and program) is read back through APB after firmware
has written it. The register test checks that readback on its own.

Bound checkers
--------------

The checkers are bound into ``gly_top`` by ``dv/checkers/gly_binds.sv`` and
observe the top ports and the interface instances inside the top. Each
failure prints one line with the clock, the checker and the item concerned,
and is counted into the test result.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Checker
     - Properties
   * - ``gly_chk_window``
     - A code port (read, write, receive enable, write DQS, Vref) changes only
       at an edge after a cycle with ``phyupd_req`` and ``phyupd_ack`` both 1,
       except in reset. One window has at most ``WINDOW.WIN_LEN`` cycles in
       which a code changes.
   * - ``gly_chk_carry``
     - The coarse and fine fields of one code change together. A code changes
       at most once per window, so a carry that lands in two cycles fails. A
       code whose shadow limit flag is set moves at most 2 fine steps per
       change, so the first half of a split carry shows as a jump of about one
       UI and fails.
   * - ``gly_chk_step``
     - A code whose shadow limit flag was set when its step was computed (two
       clocks before it changes) moves no more than 2 fine steps from its
       value before the window, in a window of any type. The codes of one
       (rank, group) change in at most one cycle of a window. The limit flags
       are internal, so on the netlist only the second rule is checked.
   * - ``gly_chk_ledger``
     - A model of the outstanding reads is kept from the command port. Every
       pop of the ledger has a read behind it, matches the oldest read in
       rank and kind, happens exactly at ``now == due_clk + RETIRE_LAG`` and
       is never missed. The head is never already late, so due clocks rise
       strictly. At most ``LEDGER_DEPTH`` reads are outstanding, every read
       retires within 83 clocks, ``phyupd_ack`` is never 1 with a read
       outstanding, and a training or firmware request never rises with one.
   * - ``gly_chk_handshake``
     - A presented command and its write data stay unchanged until accepted.
       No command is accepted while ``phyupd_ack`` is 1. No new command is
       presented while a training or firmware window is requested.
       ``phyupd_req`` rises again only after ``phyupd_ack`` has been 0 for a
       cycle, falls the cycle after the acknowledge drops early, and keeps its
       type while it is up. ``cmd_valid``, ``phyupd_req`` and ``pready`` are 0
       in every cycle of reset after the first two clocks of simulation. The
       internal job and shadow-write links hold their requests until accepted,
       and the window kind is held while the window is requested.
   * - ``gly_chk_progress``
     - A step ends within ``STEP_TIMEOUT`` + 8 clocks of its boundary (the
       program start or the end of the previous step), and the program ends
       within the same bound after its last step. A ``TIMEOUT`` comes no
       earlier than ``STEP_TIMEOUT`` and no later than ``STEP_TIMEOUT`` + 8
       clocks after the boundary. After ``TIMEOUT`` or ``ABORTED`` the block
       becomes idle or reports stuck within ``CLEANUP_TIMEOUT`` + 8 clocks,
       and stuck is never reported before ``CLEANUP_TIMEOUT``. An abort ends
       the running step, or between steps the program, within 2 clocks of
       ``CTRL.ABORT`` reaching the sequencer, and an accepted start raises
       ``STATUS.BUSY`` within 8 clocks.
   * - ``gly_chk_order``
     - Order of the block's own work, from the ports alone: the command port,
       the update handshake, the code outputs, and APB as the testbench drives
       it (a copy of the configuration from completed writes, and ``STATUS``
       and ``STEP_STATUS`` as the testbench reads them). A code output changes
       only in the clock after one in which ``phyupd_req`` and ``phyupd_ack``
       are both 1. From each ``START`` the checker follows the program rank by
       rank: every table range in order, then the step's traffic position by
       position, where a position is the traffic between two changes of the
       swept codes, then its exit range and, after a write eye, the oscillator
       measurement. Every position runs exactly its traffic
       (``2 * (HI - LO + 1)`` pattern reads, ``PASSES * N`` pattern reads or
       WRs, ``READS`` gate reads or ``STROBES`` strobes), and every read or
       write pass runs ACT, its WRs and RDs at ``TRAIN_COL + 16 i``, and PRE.
       Latency phases are ``CENTRE + p * 2^(FINE_W-3)`` on every lane, ``p``
       from 0 to 7. The nominal read-eye sweep and the write-eye sweep put one
       code on every lane, 0 to ``CODE_MAX``, the read sweep at the nominal
       Vref on every group. The other Vref points follow in walk order with
       one Vref on every group, and at each point every lane walks from a
       start code (down, then up from the code above the start, then back to
       the start), or scans at ``k * 2^(FINE_W-2) + 2^(FINE_W-3)`` for at most
       16 positions and then walks, and the point ends at the position at
       which every lane has finished. Leveling runs four coarse positions at
       ``k * 2^FINE_W``, then the mid range, then the fine search. The gate
       step runs a whole-UI beat position, then a half-UI one, then the fine
       search. In a fine search every group that moves goes up one code per
       position from a start on the half-UI grid (or 0), never moves again
       once it stops, and moves ``2^(FINE_W+1)`` times unless its window is
       clipped at 0 or at the top of the range, and the search ends with its
       longest window. After ``CTRL.ABORT`` the only commands are the one
       already presented, the precharge of an open row (in the bank of the
       last ACT, or of all banks) and the step's whole exit range, and no
       training window is requested. An abort after a step's last command
       and before the next step's first may end either step, so the exit
       range may be the next step's. An oscillator measurement that has
       presented its first command runs to its end, and after a stop that
       follows the write eye's exit range it may still be sent whole. A gate read is
       presented no earlier than ``1 + GATE_CFG.GAP`` clocks after the
       previous one was accepted, and the first command of the oscillator
       read range is accepted at least ``TRK_OSC.WAIT`` clocks after the last
       command of the start range. A training window rises only after a
       ``START`` or a write of ``TRK_EN`` and before ``STATUS`` has been read
       idle, and a tracking window only with ``TRK_EN`` set and not while a
       step runs. A firmware window rises only while a ``CTRL.APPLY`` is
       outstanding. It stays outstanding across ``START`` and cleanup until a
       read of ``IRQ_STATUS`` shows ``APPLY_DONE`` set, after the bit was read
       clear or cleared since the ``APPLY`` write. ``STATUS`` never
       names a step behind the command stream and gives the type of the
       program entry it names. In ``STEP_STATUS`` no entry has a status after
       one that did not run, after a status that ends the rank, or past the
       program's ``END``, and a rank that stopped the program is followed by
       ranks without status. Once a timeout can have ended a step
       (``STEP_TIMEOUT`` clocks after the last command of the step before),
       the checker stops following the program until the next ``START``.
   * - ``gly_chk_vr``
     - The valid and ready rule for one internal link. It is instantiated by
       ``gly_chk_handshake`` for each job and shadow-write link.

One further bound checker, ``gly_chk_cover``, holds the cover properties of
"Cover points" that belong to no invariant checker.

The 8-clock slack of the progress checker covers the clocks between a step
boundary and the first cycle of the step, which the ports do not show. A
program of ``E`` entries run for ``R`` ranks therefore completes within
``E * R * (STEP_TIMEOUT + 8)`` clocks, plus ``CLEANUP_TIMEOUT + 8`` when it ends
by timeout or abort. The tests measure the exact figures (2 clocks after the
boundary for a timeout, ``CLEANUP_TIMEOUT`` exactly for stuck).

The checkers of the table other than ``gly_chk_order`` were shown to fail in
two ways when they were first written. A stub of the top with the same ports
and interface instances was driven through one violation of each property and
one legal case, and each checker fired on the violation only. Then a copy of
the real top, kept outside the repository, was built with one-line faults
chosen at run time, and each fault was run against the test named below.
Properties added to a checker after these runs are not part of them, and no
fault of the copy was aimed at ``gly_chk_window``.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Fault in the copy of the top
     - Test
     - Fails
   * - fine code of one lane reaches its port a cycle late
     - ``read_eye``
     - ``gly_chk_carry``
   * - compare unit reads the ledger clock one ahead
     - ``read_eye``
     - ``gly_chk_ledger``
   * - a held command changes type every other cycle
     - ``read_eye``
     - ``gly_chk_handshake``
   * - training windows reported as tracking windows
     - ``read_eye``
     - ``gly_chk_step``, ``gly_chk_carry``
   * - sequencer times out 40 clocks late
     - ``grant_timeout``
     - ``gly_chk_progress``
   * - one write data bit inverted
     - ``write_eye``
     - command stream check
   * - one group's Vref port one code high
     - ``vref_2d``
     - Vref prediction

``gly_chk_order`` was shown to fire on faults of the design, each applied
to a copy of the tree. They are deliberate test bugs and are
never part of the product. The fault, the test and the first message of the
checker are listed in "Deliberate faults of the order checker" in the
testbench description.

Command monitor
---------------

A monitor in the test layer records every accepted command with its clock and
every window, and splits the stream at each step end. When a step ends with
``OK`` or ``ITEM_FAIL`` its commands are checked by the reference model.
Within each command-table range the clocks between two accepted commands must
be at least one plus the first entry's ``WAIT`` and the ``WAIT`` of every
``WAIT`` entry between them. For a latency step the monitor also checks that
the read codes are back at their values from the program start. In the
read-eye test with early window closes it checks that every pattern read of a
sweep at the nominal point meets equal read codes on all lanes, which shows
that no traffic ran while part of a position was still pending.

Tests
-----

Main path and robustness
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Test
     - Stimulus
     - Checks
   * - ``smoke``
     - The gentle channel and controller of "Smoke test" in the testbench
       description. Latency preset, a table step and a read-eye sweep on
       rank 0 at one Vref point.
     - Both steps ``OK``, ``PROG_DONE``. Every lane centred within 2 steps,
       with its read code equal to its reported centre. The same test runs on
       the netlist (see "Synthesized netlist").
   * - ``read_eye``
     - Channel over the whole target envelope (lane skew to 1.5 UI, group
       skew to 3 UI, eyes of 0.35 to 0.6 UI, jitter of 3 steps). Latency
       preset, one read-eye sweep on rank 0 with ``N`` = 8 and ``P`` = 3.
     - Both steps ``OK``, ``PROG_DONE``. Every lane centred within 2 steps,
       centre equal to the rounding rule and to the code port. Eye map,
       Vref and the command stream of both steps.
   * - ``latency``
     - Eyes of 0.35 UI, lanes at 0.5 and 1.5 UI either way and 4 steps
       inside the range ends, ``LATENCY`` preset to 0. Program of table,
       latency and read eye.
     - ``LATENCY`` equals the alignment rule's prediction. Every live lane
       has its expected centre inside the code range at that latency. Read
       codes restored at the end of the latency step, 8 phases of
       ``2 * (HI - LO + 1)`` pattern reads each, then the read eye against
       the reported latency.
   * - ``straddle``
     - Four lanes with centres at 1.0 and 3.0 UI and one step beside them.
     - Their passing runs cross a UI boundary, every lane within target,
       coarse and fine ports equal to the centre.
   * - ``dead_lane``
     - Three dead lanes and one group with every lane dead. Read codes
       preset through the code window to values away from reset.
     - ``ITEM_FAIL`` status and interrupt. Dead lanes failed and at their
       preset codes, the dead group in ``GROUP_FAIL`` with its Vref kept,
       ``FAIL_INFO`` names the dead group, rank and step, live lanes within
       target.
   * - ``early_close``
     - The controller drops the acknowledge after 1 to 4 application cycles
       in 30% of windows and in the first one. ``WIN_LEN`` is 8.
     - Centres within target, ``ACK_DROP`` set, every pattern read meets a
       whole position.
   * - ``grant_timeout``
     - ``STEP_TIMEOUT`` of 20,000 clocks. Grants stop after 20 windows, with
       a request pending.
     - ``TIMEOUT`` at the bound, the request withdrawn, the next entry not
       run, ``STATUS.DIRTY`` while codes are away from the start, codes back
       at their start values after the next (firmware) window.
   * - ``abort_pending``
     - Grants stop after 20 windows. ``CTRL.ABORT`` 50 clocks into a pending
       request.
     - ``ABORTED`` in the clock after the write, the request withdrawn
       within 64 clocks, restore as in ``grant_timeout``.
   * - ``apply_withdraw``
     - A code-window write and ``CTRL.APPLY`` with grants withheld, then a
       table and a read-eye step started while the firmware request waits.
       Once with ``CTRL.ABORT`` 2,000 clocks into the program, once with a
       ``STEP_TIMEOUT`` of 20,000 clocks.
     - The firmware request withdrawn within 2 clocks of the step end, no
       request during cleanup, the request raised again with the code still
       pending and ``STATUS.DIRTY`` set, then with grants back the written
       code on the port, ``APPLY_DONE`` set and the read codes and Vref at
       their start values. The firmware request holds back every command of
       both runs, so the program then runs once more without it, ends
       ``OK`` and meets the target with some command held by backpressure.
   * - ``stuck_cleanup``
     - The controller stops accepting commands for good 300 commands into the
       sweep. ``STEP_TIMEOUT`` 20,000, ``CLEANUP_TIMEOUT`` 2,000.
     - ``TIMEOUT`` at the step bound, then ``STUCK`` at the cleanup bound,
       the stalled command still presented and unchanged, ``START`` refused
       while stuck. After release, cleanup completes, ``START`` is accepted
       and the rerun meets the target.
   * - ``reset_mid_sweep``
     - Reset for 3 clocks during a read pass with ``PAT_RD`` = 1, the row
       open and the DRAM in pattern mode. The DRAM model's command check
       reports an ACT of the rerun to the bank left open.
     - A read of ``ID`` starting in the first cycle after reset returns the
       ID without error. Codes at reset values. After reprogramming, a full
       rerun ends ``OK`` and meets the target.
   * - ``table_precharge``
     - Table entry 0 is a PRE to bank 31 with ``COL`` 0x400, first without
       ``PRE_ALL`` and then with it, run by a table step on both ranks.
     - The entry reads back as written. The PRE reaches the port with
       ``cmd_bank`` 31 and ``cmd_col`` 0 without ``PRE_ALL`` and 0x400 with
       it, once per rank.
   * - ``apb_regs``
     - Register accesses at reset, idle and busy.
     - Reset values (0 where the map gives none), read and write with
       reserved bits reading 0, byte strobes, every table and program field
       read back, ``PSLVERR`` for writes to read-only registers, for unmapped
       addresses and for ranks, lanes, groups and code indices the build does
       not have, W1C and ``irq``, configuration writes and ``START`` refused
       while busy, ``CTRL`` without ``START`` changing nothing else while busy,
       ``IRQ_ENABLE`` writable while busy, code window writes applied by
       ``CTRL.APPLY`` in a window of type 2 with bits above the code ignored,
       partial-strobe code writes refused, ``START`` clearing the step status
       of the previous run.
   * - ``apb_conflicts``
     - Back-to-back results and eye-map reads through a read-eye step. Then
       W1C writes of ``ACK_DROP`` swept over the clocks after each
       acknowledge, with every acknowledge dropped early.
     - Each read returns 0 or the final word and completes within
       ``LANES`` + 8 clocks, at least one read meets an engine write. No
       ``ACK_DROP`` event at or after its W1C is lost, a cleared bit stays
       clear, at least one event falls in the clearing cycle.

Two-dimensional eye, write eye and ranks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Test
     - Stimulus
     - Checks
   * - ``vref_2d``
     - Eight Vref points 6 codes apart, nominal point 3, whole target
       envelope.
     - Centres within 2 steps. Each group's Vref equals the model's choice
       from the reported eye map, eye-map live counts and width agree with
       the lane results, the Vref walk follows the specified order, and the
       chosen point is within the jitter's reach of the channel's best.
   * - ``vref_ascending``
     - Sixteen ascending points from 34 to 94, nominal point 7, lanes closed
       at the first point, one dead lane.
     - Every healthy lane centred, the dead lane failed, Vref choice and walk
       as in ``vref_2d``.
   * - ``write_eye``
     - Write DQS and read codes preset from the channel through the code
       window, one write eye on rank 0, whole target envelope.
     - Every write centre within 3 steps and on the port, every training WR's
       data against the PRBS15 model.
   * - ``write_straddle``
     - Four write eyes centred on or one step beside a UI boundary.
     - Their passing runs cross the boundary, every lane within target.
   * - ``two_ranks``
     - Both ranks, read eye and write eye, independent skews per rank.
     - Every step ``OK`` on both ranks, read and write centres of both ranks,
       six command streams.
   * - ``rank_disabled``
     - ``RANK_EN`` with rank 1 only.
     - Rank 1 trained, no command to rank 0, its status, results and codes
       untouched.
   * - ``vref_closed_nominal``
     - Eight Vref points 4 codes apart, nominal point 6. One lane is closed at
       every point except points 2 to 5, where its eye is 0.4 UI wide. A
       second lane of its group is dead.
     - ``ITEM_FAIL`` for the dead lane, which is failed and keeps its code.
       The closed lane is centred within 2 steps of the channel's centre. Its
       group's Vref equals the model's choice from the reported eye map and
       lies at points 2 to 5, the map counts the group's live lanes without
       the dead one and has width 0 at every other point, and the walk
       follows the specified order.
   * - ``timeout_vref``
     - A first run measures the Vref loop, a second run has ``STEP_TIMEOUT``
       halfway through it.
     - ``TIMEOUT`` after the walk has started, read codes and Vref back at
       their start values after the next window.
   * - ``abort_write``
     - ``CTRL.ABORT`` right after a training WR, ten positions into a write
       eye, with the training row open.
     - ``ABORTED`` in the clock after the write, the next entry not run, the
       row closed by cleanup, write codes restored after the next window.

Leveling, gate, targets and tracking
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every test that runs the leveling or the gate step sets ``LVL_CFG.STABLE`` to
4 unless its row says otherwise. With three steps of DQS jitter the noise
width of the gate's DQS samples is 4, so 4 is the least value that the
specification allows for the gate, and it also lies inside the leveling
range for a feedback noise of 3 steps.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Test
     - Stimulus
     - Checks
   * - ``level_flyby``
     - Fly-by skews from 0 to 3 UI, including 0.8, 1.2 and 2.5 UI, with
       noisy feedback near every transition.
     - Every write DQS code within the noise band of the leveled point, so
       the neighbouring CK edge is rejected, and the strobes per position.
   * - ``level_stable_min``
     - The fly-by skews of ``level_flyby`` with the widest noisy band of the
       model (``fb_noise`` of 3, 5 codes), one strobe per position and
       ``LVL_CFG.STABLE`` at 3, the least value with which a band of 5 codes
       cannot hold a stable run of zeros followed by one of ones. Three runs
       with fresh noise.
     - Every write DQS code within the noise band of the leveled point, so
       the falling and the neighbouring rising CK edges are rejected, in every
       run.
   * - ``level_no_feedback``
     - One group, then a whole rank, with feedback stuck.
     - The groups fail and keep their codes, the step ends within its bound,
       ``FAIL_INFO`` names the group.
   * - ``level_abort``, ``level_reset``
     - Abort and reset during leveling with the DRAM in leveling mode.
     - Cleanup leaves leveling mode, an APB access in the first cycle after
       reset, then a clean rerun on target.
   * - ``gate_phase``
     - DQS edges within 4 fine steps of either sampling phase.
     - Every gate code within the jitter of the channel's value.
   * - ``gate_glitch``
     - A glitch before the true preamble.
     - The glitch is never taken, gate codes on target.
   * - ``gate_short_preamble``, ``gate_short_preamble_one_read``
     - DDR5's one-clock read preamble (``PRE_BEATS`` 2, DQS high for one UI
       and low for one UI before the toggles) with the pattern 1, 0, 1, 0,
       1, 0, 1, 0 (``PAT_LEN`` 8), ``FRACTION`` 16, ``GAP`` 1,
       ``LVL_CFG.STABLE`` 5 and ``LATENCY`` at the channel's round trip.
       Every group has a DQS offset between 0.97 and 0.99 UI and 2.5 steps
       of jitter on each DQS sample, so every phase-0 sample lies within two
       steps of a DQS edge. Eight channels on both ranks with ``READS`` 2,
       or with ``READS`` 1 in the second test.
     - Every group is either in ``GROUP_FAIL`` with its code from the step's
       start, or has its receive-enable code within 3 steps of the
       preamble's rising edge less ``FRACTION``. The reference model applies
       the gate rules to the DQS windows seen at the ports, and the block
       must match its beat codes, fine window, failures and final codes
       exactly. The step ends ``ITEM_FAIL`` exactly when a group failed.
   * - ``gate_probe_preambles``
     - Sixteen channels with one gate step on both ranks each. ``PRE_BEATS``
       takes every value from 1 to 15 with a preamble of that length, DDR5's
       setting where there is one and otherwise low beats ending in 1, 0, 1,
       0, and the sixteenth channel has the DDR4-style two-clock preamble
       (high for three UI, then low). ``PAT_LEN`` is drawn from
       ``PRE_BEATS + 1`` to 31, so that long patterns reach past the 16
       toggles into the low DQS after them. ``READS`` (1 to 15), ``FRACTION``
       (0 to 255), ``GAP`` (from the least that holds the preamble and a
       1.5 tCK postamble up to 15) and ``LVL_CFG.STABLE`` (from the noise
       width up to 15) step through their ranges. The DQS jitter peaks at 3
       steps, split between the burst and each sample, or at 2 steps. DQS
       offsets lie within 3 steps of 0, of 1 UI and of the half UI, or are
       drawn.
     - As ``gate_short_preamble``, with the peak DQS jitter (the noise width
       less one) as the tolerance.
   * - ``gate_probe_alias``
     - Twenty channels with patterns that match again one, two or four UI
       later: the one-clock preamble with ``PAT_LEN`` 1, 2, 3, 8, 17, 18, 19
       and 31, a one-beat preamble (high) with ``PAT_LEN`` 1 to 3, the
       DDR4-style preamble with ``PAT_LEN`` 1 and 2 (all ones), the
       three-beat preamble 0, 1, 0 with ``PAT_LEN`` 2, the four-beat
       preamble 1, 0, 1, 0 (a copy of the toggles) with ``PAT_LEN`` 4 and
       12, and eight-beat preambles of period four, 1, 1, 0, 0 with
       ``PAT_LEN`` 1, 2 and 4 and 0, 0, 1, 1 with ``PAT_LEN`` 4. ``READS``
       is 1 to 3 in most runs, and DQS offsets lie within 4 steps of 0 or
       1 UI, or at the half UI.
     - As ``gate_probe_preambles``.
   * - ``gate_probe_latency``
     - Sixteen channels with ``LATENCY`` one beat above or one beat below
       the round trip, as the latency step may leave it, with the one-beat,
       one-clock, two-clock, DDR4-style, three-clock and four-clock
       preambles. Then four channels with a glitch of 1 UI two beats before
       the one-clock or the two-clock preamble and ``LATENCY`` one beat low,
       which puts the glitch inside the DQS window. ``READS`` 1 to 3, DQS
       offsets as in ``gate_probe_alias``.
     - As ``gate_probe_preambles``.
   * - ``gate_probe_burst_end``
     - Sixteen channels with a glitch of 1 UI two beats before the preamble
       in every group, ten with the one-clock preamble and six with the
       two-clock one. ``PAT_LEN`` is ``PRE_BEATS + 17``, so the pattern ends
       on the first low beat after the burst. ``LATENCY`` lies one beat
       below, at or one beat above the round trip and ``READS`` is 1 to 3.
       DQS offsets, jitter, ``FRACTION`` and ``GAP`` are as in
       ``gate_probe_preambles``.
     - As ``gate_probe_preambles``. No code may lie nearer the glitch's
       rising edge less ``FRACTION`` than the preamble's, and at most 2 % of
       the groups may fail. Every run with the one-clock preamble and
       ``LATENCY`` not above the round trip must have a group whose windows
       a pattern of ``PRE_BEATS + 8`` beats would match at the glitch.
   * - ``gate_glitch_intermittent``
     - Four channels with the two-clock preamble, ``PAT_LEN`` 21 (the
       preamble, the burst's 16 toggles and the postamble's first beat),
       ``READS`` 3, ``FRACTION`` 16, ``GAP`` 1, ``LVL_CFG.STABLE`` 3 and
       ``LATENCY`` at the round trip. DQS offsets of 0.05 to 0.95 UI and half
       a fine step of jitter on each DQS sample. Before each group burst,
       with a chance of one half, DQS is high for 1 UI that starts 1 or 2 UI
       ahead of the preamble. A table step, then the gate step on both
       ranks.
     - No ``GROUP_FAIL`` and the step ends ``OK``. Every gate code equals
       the reference model's from the windows seen at the ports and lies
       within one step of the preamble's rising edge less ``FRACTION``. Some
       group's reads must differ below the match, otherwise the run fails as
       one that did not meet the case.
   * - ``centring_0`` to ``centring_9``
     - 40 seeded channels in the whole envelope (skews to 1.5 UI, group skew
       to 3 UI, eyes of 0.35 to 0.6 UI, jitter of 3 steps), full program on
       both ranks.
     - Every read point within 2 steps and every write point within 3 of
       the channel's true centre, misses printed per bit.
   * - ``budget``
     - Both ranks, 16 Vref points, refresh every 1,404 clocks for 106, grants
       delayed by 64 clocks. ``+GATE_GAP=n`` sets ``GATE_CFG.GAP``.
     - Full training within 1,000,000 clocks, the count and the clocks of
       each step type printed. Refresh holds commands back for 106 of every
       1,404 clocks, and a position whose traffic meets a refresh waits for
       its end, so a change of a few clocks per position mostly disappears
       in these waits. The gate-read spacing (three clocks per gate position
       at ``GATE_CFG.GAP`` 1) changes the count by 17 clocks and the gate
       step by 55, measured with ``+GATE_GAP=0`` and ``+NO_SEAMLESS_DQS``.
       With the DRAM's seamless reads and a ``GAP`` of 0 only the first gate
       read of a position has a preamble, and in the four-group build the
       gate step then failed its groups (``ITEM_FAIL``).
   * - ``track_target``, ``track_target_integer_jitter``,
       ``track_target_low_jitter``
     - Full training of both ranks (table, latency, leveling, gate, read eye
       at 16 Vref points, write eye), settle, then 400,000 clocks in which
       read and write centres ramp one step per 4,000 clocks, with grants
       every 8,000 clocks and controller traffic to every rank. Jitter of 3
       steps, drawn in whole steps in the second test, or 1 step in the third.
       Read skews lie between -0.75 UI and a limit that leaves every centre
       104 steps below the range end, so the alignment rule picks the
       channel's latency.
     - Read error against the true centre at the reported latency, and write
       error against the trained write centre plus the write drift since the
       rank's oscillator baseline, within 3 steps. Worst error printed per
       lane and per grant period, windows at most 8,000 clocks apart.
   * - ``track_carry``, ``track_clamp``
     - Drift that carries a code across a UI boundary, and drift past the
       range end.
     - The carry is applied in one write, the clamped code holds at the range
       end with the ``CLAMP`` interrupt and no wrap.
   * - ``track_settle``
     - Read and write ramps of one step per 4,000 clocks from rank 0's write
       eye on, paused only during the last rank's write eye, so that settle
       and tracking run under the ramp. Grants every 8,000 clocks after
       hand-off.
     - At hand-off every write code within the centring target. A read code
       must lie within the centring target of the channel's centre at some
       clock of the span that its settle target can aim at. The span ends
       ``U = LEAD + INTERVAL / 2`` clocks after the last training window
       ends, and starts earlier by the age limit of read targets given below.
       After the first tracking window every read and write code within the
       tracking target of the centre ``TRK_PRED.LEAD`` clocks ahead, then the
       tracking target for 40,000 clocks.
   * - ``track_settle_write``
     - Write drift alone between rank 0's write eye and the end of the last
       rank's read eye.
     - Codes within the centring target at hand-off, then the tracking target.
   * - ``track_stop``
     - Tracking under the ramp with grants every 8,000 clocks, stopped for
       20,000 clocks while the ramp goes on, then restarted by setting
       ``CTRL.TRK_EN``.
     - No code moves and no window while stopped. The restart passes through
       settle (``STATUS.BUSY``, ``TRK_STATUS`` state 2, a training window,
       ``PROG_DONE``). After the first tracking window every read and write
       code within the tracking target of the centre ``LEAD`` clocks ahead,
       then the tracking target for 60,000 clocks.
   * - ``track_stop_osc``
     - Tracking under the ramp. ``CTRL.TRK_EN`` is cleared in the oscillator
       wait of a rank 0 measurement while grants are held back, then,
       after a restart, a few clocks into a tracking window.
     - The stopped measurement issues its count reads after ``WAIT`` and
       ``STATUS.TRACKING`` stays set until they are issued,
       ``TRK_STATUS.OSC_COUNT`` keeps its value, and neither a code nor
       ``phyupd_req`` moves afterwards. The stopped window applies every
       group whose write code trails the channel's centre ``LEAD`` clocks
       ahead by 1.5 steps or more, by at most two steps per code, and no
       code moves or window is requested after it.
   * - ``track_osc_bound``
     - ``OSC_BOUND`` of 1,024 counts and no drift. One oscillator count of
       rank 0 is replaced by its true value plus 4,096, then a write ramp of
       one step per 4,000 clocks.
     - No write code moves, ``TRK_STATUS.OSC_REJECT`` and
       ``IRQ_STATUS.ITEM_FAIL`` are set (and clear before), then the write
       ramp is tracked within 3 steps.
   * - ``track_fair``
     - ``WINDOW.WIN_LEN`` of 5, written during a stop, then a read ramp of one
       step per 1,000 clocks with grants every 1,000 clocks for 40 windows.
     - The error class of every (rank, group) is worked out from the tracking
       shadow writes and the code ports. A group of the largest class must be
       applied within ``ceil(D / WIN_LEN)`` windows. ``D`` counts every group
       that was in the largest class as a window of the wait opened or was
       applied in one, because groups that join the class ahead of the
       waiting group delay it as the interface allows. A window in which the
       group's own shadow is written does not count. Over the run the class
       holds more groups than the windows can take.
   * - ``track_apply_limit``
     - After training and a stop, a code-window write and ``CTRL.APPLY`` with
       grants withheld, then tracking started by an empty program without
       settle and a read ramp of one step per 1,000 clocks. Grants return when
       a quarter of the lanes have a read target more than 2 steps from their
       code, or after 60,000 clocks.
     - The first window after the grant has ``phyupd_type`` 2. In it no read
       or write code moves more than 2 fine steps, and at least one read code
       takes a full two-step move. The test reports how many lanes had a read
       target or a channel centre more than 2 steps away at the grant.
   * - ``track_start_after_settle``, ``track_start_after_settle_mirror``
     - Leveling and gate preset, 3 steps of jitter and no drift. Table and
       read eye on both ranks with ``CTRL.SETTLE_EN`` set and ``TRK_EN``
       clear. Every read centre then moves 6 steps up (down in the mirror,
       whose skews are mirrored to leave the room below), and the same
       program runs again with ``TRK_EN`` set and ``SETTLE_EN`` clear, so
       tracking starts without settle and without an oscillator baseline.
       Controller traffic and prompt grants from the end of the second
       program's last step, then 64,000 clocks of tracking.
     - The first program ends idle with ``TRK_STATUS`` reading 16 settled
       rounds. The second ends tracking with no baseline. At the end of
       every tracking window every read code lies within the tracking target
       of its channel centre, and the lane windows beyond the centring target
       are counted. No write code moves. The first window that moves a read
       code obeys the rule of ``track_start_no_settle_votes``. A phase kept
       from the first program's settle would lie 6 steps off the codes.
   * - ``track_start_no_settle_votes``
     - One program from reset, table and read eye on both ranks with
       ``TRK_EN`` set and ``SETTLE_EN`` clear, 16 reads per pass. Every read
       eye is 30.1 steps wide at the Vref code used, so with 3 steps of
       jitter every read within 12 steps of the centre passes and the read
       eye centres almost every lane exactly. Each centre lies 6 to 10 steps from
       the last sweep code minus one UI, below it in even groups and above it
       in odd groups, so the sweep's last positions (and its first, through
       the eye three UI down) give saturated votes of one sign per group.
       Controller traffic and prompt grants from the end of the last step,
       then 24,000 clocks of tracking.
     - In the first tracking window that moves a read code, no lane whose
       code and whose group's codes sat on their centres as the window
       opened moves two steps or more away. The first pass after the
       initialisation has ``P`` at the active code and ``R`` at 0, so a
       target lies ``X / 2 + F`` from its code, with ``F`` a quarter of the
       group's mean innovation at the specified settings. Votes taken at the
       centre give ``D / T`` of mean 0 with a deviation of about 0.18 over the
       32 draws of a collection, while a move of two steps needs ``X`` of
       about 2.6 steps (``D / T`` of 0.87, five deviations). A collection of
       saturated votes taken at other codes gives ``X`` of 3.2 steps and a
       move of two. Later windows are not held to this rule, because the
       rate by then carries noise of its own. The checks of
       ``track_start_after_settle`` otherwise apply.
   * - ``track_osc_reject_ramp``
     - Table, read eye and write eye on both ranks with settle, 3 steps of
       jitter, ``OSC_BOUND`` 1,024, ``PERIOD`` 2,000, ``WAIT`` 200,
       ``KI_SHIFT`` 14 and ``LEAD`` 8,000. The oscillator count falls 4 counts
       per step of write drift and ``TRK_GAIN`` is -64. From hand-off the
       write centres rise one step per 4,000 clocks, grants fall on an
       8,000-clock grid and the controller reads. The next rank 0 measurement
       after 60,000 clocks of tracking latches a count of 0 in every group,
       at least 1,500 counts from every baseline.
     - ``TRK_STATUS.OSC_REJECT`` and ``IRQ_STATUS.ITEM_FAIL`` are clear
       before the bad counts and set within ``PERIOD`` of their latch. Every
       write code within 3 steps of its trained centre plus the drift since
       its rank's baseline, and every read code within 3 steps of its
       centre, over the 60,000 clocks before the latch and the 80,000 clocks
       after it. A count that was applied, or that replaced the last
       accepted count, would move the write codes of rank 0 to the range
       end. A ``dt`` taken from the rejected measurement instead of the last
       accepted one changes the next rate by about an eighth and a target by
       about a quarter step, which this check does not resolve.
   * - ``track_reset``, ``track_apb``
     - Reset during tracking, APB result reads during tracking.
     - Clean rerun, results unchanged and readable.
   * - ``track_ramp_handoff``, ``track_ramp_handoff_mirror``
     - Training with leveling and gate preset, then four restarts through
       settle with prompt grants. At each hand-off a ramp of one step per
       4,000 clocks starts, and grants come on a fixed 8,000-clock grid laid
       so that the ramp starts 200, 2,000, 4,000 and 7,800 clocks after a
       slot. The cases alternate in direction, rising first in
       ``track_ramp_handoff`` and falling first in the mirror, so both
       directions meet every phase and the drift stays within one case. The ramp
       that starts 200 clocks after a
       slot begins a twentieth of a step in. Each case runs 60,000 clocks,
       and the drift then holds for 40,000 clocks of tracking before the next
       stop.
     - ``SETTLE_OK`` at every hand-off, the tracking target, the window rule,
       and every read and write code taking the full limit once, with a
       frozen offset between -1 and 3 that never grows.
   * - ``track_ramp_late``, ``track_ramp_late_mirror``
     - As above, but each ramp starts after 100,000 clocks of tracking
       without drift, at the four phases against the grid.
     - As above.
   * - ``track_traffic_gap``
     - Grants on the grid and the ramp. After 40,000 clocks the controller's
       traffic stops for 20,000 clocks, then runs for 40,000 more. The
       block's own oscillator reads go on.
     - The tracking target, the window rule in every window of the gap, at
       least two windows in the gap, frozen offsets as above. Votes per lane
       before and during the gap are counted from the slice ports and printed.
   * - ``track_restart_slow``
     - Grants on the grid and the ramp, 60,000 clocks of tracking, then a stop
       and a restart while the ramp goes on, with grants on the grid also
       during the restart's settle.
     - Before and from the restart's hand-off on, 60,000 clocks each: the
       tracking target, the window rule and frozen offsets as above.
   * - ``track_restart_hold``
     - Table, read eye and write eye on both ranks with settle, on a channel
       with eyes of 0.45 to 0.6 UI and 3 steps of jitter, the loop settings
       of the specification's table, ``OSC_BOUND`` 0, controller traffic and
       prompt grants. After hand-off the read and write centres rise one
       step per 4,000 clocks for 40,000 clocks and then hold.
       ``CTRL.TRK_EN`` is cleared as they come to rest and set again 45,000
       clocks later. The ramp, the stop and the restart are repeated with a
       stop of 65,000 clocks.
     - Each restart passes through settle with a training window and
       ``PROG_DONE``. ``SETTLE_OK`` and ``ITEM_FAIL`` agree, and
       ``FAIL_INFO`` names step 0 when settle reports. From the restart's
       hand-off, or from 10,000 clocks after it when settle reported, every
       read and write code stays within the tracking target for 30,000
       clocks. From the first hand-off to the end of the test no read or
       write code lies outside its eye, sampled every 50 clocks. The mean
       move of each rank's read codes in the first settle window of a
       restart is printed.
   * - ``track_restart_probe_short``
     - As ``track_restart_hold``, with ``OSC_BOUND`` 1,024, every read and
       write skew clipped so that 16 steps of headroom lie on either side of
       its centre, and prompt grants throughout. Three cases follow each
       other in tracking. The read and write centres rise one step per 4,000
       clocks for 32,000 clocks and come to rest as ``CTRL.TRK_EN`` is
       cleared, which is set again 300 clocks later. They fall half a step
       per 4,000 clocks for 32,000 clocks and go on falling through a stop of
       2,000 clocks, the restart and its check. They rise half a step per
       4,000 clocks for 32,000 clocks and fall a quarter step per 4,000
       clocks from the clear through a stop of 8,000 clocks and on.
     - Each restart as in ``track_restart_hold``. In every settle window of
       the rounds that hold the rate (the first ``floor(ROUNDS / 4)``, told
       from the settle reads before the window) no read or write code moves
       by more than 2 steps plus the whole steps, rounded up, that the
       ramp before the stop moves in one round (2,000 clocks under prompt
       grants, the grant interval on the grid). From the hand-off every read
       and write code
       within the tracking target for 30,000 clocks, and where the write
       drift came to rest during the stop, every write code within 1 step of
       its trained centre plus the drift since its baseline. When settle
       reports, the check starts after the time in which the read loop must
       bring back a code from half the widest eye of the envelope (half the
       detector's range per ``INTERVAL`` beyond it, then ``2^CHECK + 1``
       intervals, and two steps per window under periodic grants): 18,432
       clocks with prompt grants and 88,000 with grants every 8,000 clocks.
       No read or write code outside its eye from the first hand-off to the
       end. The clocks from each rank's last count read before the clear to
       its first count read in settle are printed.
   * - ``track_restart_probe_long``
     - As above. The centres rise one step per 4,000 clocks for 32,000
       clocks and go on for the first 12,000 clocks of a 60,000-clock stop,
       then rest. They fall at that rate for 32,000 clocks and rest through a
       stop of 90,000 clocks. They rise at that rate for 32,000 clocks and go
       on for the first 10,000 clocks of a 25,000-clock stop, so that the
       first count of settle comes 32,768 to 65,534 clocks after the last
       count before the stop.
     - As above.
   * - ``track_restart_probe_reverse``
     - As above, with tracking grants every 8,000 clocks and prompt grants
       during the restart's settle. The centres rise half a step per 4,000
       clocks for 40,000 clocks, then fall at that rate from the clear
       through a stop of 45,000 clocks, the restart and its check. They rise
       at that rate for 40,000 clocks, and from the clear through a stop of
       100,000 clocks and on, the read centres rise and the write centres
       fall a quarter step per 4,000 clocks. Then the read centres fall and
       the write centres rise half a step per 4,000 clocks for 40,000 clocks,
       and from the clear through a stop of 40,000 clocks and on the read
       centres go on falling while the write centres rest.
     - As above.
   * - ``track_restart_probe_grid``
     - As above, with grants every 8,000 clocks also during the restart's
       settle. The centres rise half a step per 4,000 clocks for 40,000
       clocks and rest through a stop of 50,000 clocks. They fall a quarter
       step per 4,000 clocks for 40,000 clocks and go on at that rate
       through a stop of 30,000 clocks, the restart and its check. They rise
       half a step per 4,000 clocks for 40,000 clocks and rest through a
       stop of 700 clocks.
     - As above.
   * - ``track_restart_ramp_grid``
     - Six channels (``+CHANNELS`` and ``+FIRST_CHANNEL`` run others), eyes
       of 0.45 to 0.6 UI, three steps of jitter and 96 steps of room above
       every centre, trained with the specified loop settings and
       ``OSC_BOUND`` 0. From the hand-off the controller reads about 0.04
       times per clock per rank and grants fall on an 8,000-clock grid of
       drawn phase, during the restart's settle too. Every centre rises one
       step per 4,000 clocks without end. ``CTRL.TRK_EN`` is cleared 40,000
       to 48,000 clocks after the hand-off and set again 5,000 to 30,000
       clocks later.
     - The restart runs settle in a training window and ends with
       ``PROG_DONE`` and ``SETTLE_OK``, which agrees with ``ITEM_FAIL`` and
       ``FAIL_INFO``. For 80,000 clocks from the restart's hand-off every
       read and write code is within 3 steps of its centre and inside its
       eye, and from the program's hand-off to the stop inside its eye. The
       rise must stay within the room above the centres.
   * - ``track_restart_ramp_prompt``
     - As ``track_restart_ramp_grid`` with four channels and prompt grants
       from the write that sets ``TRK_EN`` to the restart's hand-off.
     - As ``track_restart_ramp_grid``.
   * - ``track_restart_ramp_grid_one_step``
     - As ``track_restart_ramp_grid`` on three other channels with one step
       of jitter and ``DET_GAIN`` 16.
     - As ``track_restart_ramp_grid``.
   * - ``settle_ramp_grid``
     - Three channels of the envelope of ``track_restart_ramp_grid`` with 72
       steps of room above every centre, trained with prompt grants, no
       controller traffic and no drift. In the clock in which the last
       program step ends, and settle starts, every centre starts to rise
       one step per 4,000 clocks without end, and the controller's traffic
       and an 8,000-clock grant grid of drawn phase start with it, so that
       the settle windows fall on the grid.
     - ``TRK_STATUS`` reads state 2 after the last program step. The program
       ends ``OK`` and settle hands over with ``SETTLE_OK``. Every read code
       within 3 steps of its centre for 80,000 clocks from the hand-off
       (the clock in which ``STATUS.BUSY`` falls), and every write code
       within 3 steps of its trained centre plus the write drift since its
       rank's baseline for 80,000 clocks from the end of the first tracking
       window. The write check starts there because the first settle of a
       program gives its write targets no lead. Every code inside its eye
       from the hand-off to the end, and the rise within the room above the
       centres.
   * - ``settle_ramp_grid_one_step``
     - As ``settle_ramp_grid`` on three other channels with one step of
       jitter and ``DET_GAIN`` 16.
     - As ``settle_ramp_grid``.
   * - ``track_late_grant``
     - Grants on the grid and the ramp. Once every code takes the full limit,
       one slot is granted 1,000 clocks late, then the grid itself moves by
       1,000 clocks.
     - For every code that takes the full limit, the offset after the late
       window falls by 1,000 / 4,000 steps (within 0.05), returns at the next
       slot of the fixed grid, falls again when the grid moves, and then
       stays. The tracking target throughout.
   * - ``track_traffic_mix``
     - Grants on the grid. The controller's own accesses are 80 % reads on
       rank 0 and 20 % on rank 1. 40,000 clocks without drift, then the ramp.
     - Rank 0 sees at least twice the votes of rank 1 (counted from the slice
       ports). Without drift, each rank's read codes more than half a step
       off the centre in at most 10 % of the samples. Under the ramp the
       tracking target, the window rule, frozen offsets as above, and the mean
       frozen read offsets of the two ranks within half a step of each other.

The window rule is checked from the ports and the channel only. When a
tracking window opens, the target of every code is the channel's centre
``TRK_PRED.LEAD`` clocks later (the trained write centre plus the drift for
write codes). A code whose target lies more than 2.75 steps away (the limit,
half a step of rounding and a quarter step of phase noise) must move by
exactly 2 steps toward it in that window, once it has taken the full limit in
an earlier window since the ramp started. Windows that are cut short, or whose
``WIN_LEN`` is below the number of (rank, group) pairs, are counted but not
failed. The frozen offset of a code is its offset from the centre right after
the first window in which it took the full limit. The tests print per rank the
codes due, the short ones, and the worst lane with its frozen offset. The
three ``track_target`` tests report the window rule and the frozen offsets
without failing on them, because the requirement's figure for those runs is
the tracking error. The ramp, gap, late-grant, traffic-mix and slow-restart
tests fail on them.

Every tracking test also checks two ages at each tracking window. A read
target that the window applies must have been written no more than
``INTERVAL + RANKS * LANES + 16`` clocks before. The oscillator count in use
for each rank stands for the middle of its oscillator wait, which must lie no
more than ``PERIOD`` plus the longest set of one measurement per rank before
the window opens. A tracking run, from a hand-off to the clear of
``CTRL.TRK_EN``, must hold at least one tracking window when its first
tracking request rose earlier than the controller's longest grant wait plus
one ``INTERVAL`` before the clear, or when the channel drifted by more than
the tracking target during the run. A stop right after hand-off therefore
needs no window.

The tracking error is sampled every 50 clocks, in the clock in which each
window opens and at the end of each checked span. An error line gives the
code and the centre of the worst sample. In every tracking window no read or
write code moves by more than 2 steps between the window's opening and the
clock two clocks after it closes, checked at the ports for every rank and
lane, except the code that ``track_apb`` writes through the code window. At
hand-off every write ``RESULT.CENTRE``, the reference of the write error,
must lie within the write centring target of the channel's centre at the
drift of its rank's write eye. The stimulus is checked as well. Where the
controller's traffic is not skewed or stopped on purpose, each rank takes
0.03 to 0.05 controller reads per clock over the checked span, and a grant
on the grid comes at most 64 clocks after its slot (``track_late_grant``
only prints it). The tests that run several channels clear the ages, the
step check and the write references at each channel and count their
limits of printed misses per channel. ``+CHANNELS=0`` is an error.

Settle, hand-off and abort
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Test
     - Stimulus
     - Checks
   * - ``settle_offset``
     - Full program on both ranks in the whole target envelope, settle with
       16 rounds. When the last write eye ends, every read centre moves by
       2 to 4 steps and every group's write centre by 2 to 4 steps, which its
       oscillator count follows, with signs and sizes drawn per lane, group
       and rank. No ramp, then grants every 8,000 clocks.
     - At hand-off (``STATUS.BUSY`` falls) every read code within the
       centring target of the channel's centre, and every write code at its
       code before settle plus the write-loop step that the reference model
       computes from the oscillator counts and the clocks of the rank's
       baseline and its last two measurements before hand-off, with the
       loop's rate and its rounding toward the drift. Measurements of
       tracking are left out, because tracking measures rank 0 as soon as it
       starts. The read range that the count's age starts from is placed
       between the presentation and the acceptance of its first count read,
       and a group whose step changes inside that span may take either step.
       ``SETTLE_OK``, ``PROG_DONE``, ``TRK_STATUS.ROUNDS`` equal to
       ``SETTLE_CFG.ROUNDS``, no read code moved more than one step per
       round, settle reads in rounds of passes of ``TRAFFIC.N`` taken by the
       ranks in turn from rank 0 until each has had 64, two measurements per
       rank, each followed by the reads of one more round. After two tracking windows, 40,000 clocks within the tracking
       target.
   * - ``settle_no_drift``
     - As ``settle_offset`` without the shift.
     - As ``settle_offset``, and write codes do not move.
   * - ``abort_after_reset``
     - ``CTRL.ABORT`` in the first clocks after a reset, with nothing running,
       then the full program on both ranks.
     - No status, interrupt, command or request after the abort. The full
       training ends ``OK`` on every step and meets the checks of the
       centring tests.
   * - ``abort_table``, ``abort_latency``, ``abort_level``, ``abort_gate``,
       ``abort_read_eye``, ``abort_write_eye``
     - Full program, ``CTRL.ABORT`` in the named step of a rank drawn from the
       seed, after a number of the step's commands drawn from the seed (in the
       table step, during the ``WAIT`` of 96 clocks that follows the clean-up
       precharge). Then the full program again.
     - The step ends in the clock after the write with ``ABORTED``, earlier
       steps ``OK``, later ones without status, ``IRQ_STATUS.ABORTED``, the
       DRAM out of its training modes and its row closed. ``STATUS.DIRTY``
       while a restore is pending. After the next window the codes that the
       step sweeps are back at their values at the step's start and every
       other code is unchanged. The rerun meets the checks of the centring
       tests.
   * - ``abort_early``, ``abort_middle``, ``abort_exit``
     - Each test aborts every step type on every rank, with a reset of the
       block between cases. A case presets every code to the channel's
       trained value, enables one rank and runs a clean-up table step and the
       step under test, whose exit range is an MRW to MR60 with a ``WAIT`` of
       200 clocks, then pattern mode off and leveling off (MR60 has no
       function in the DRAM model). The read eye runs three Vref points with
       the nominal point in the middle. ``CTRL.ABORT`` is written after the
       step's first command (early), after about half of its commands, drawn
       from the seed (middle, in the table step during the ``WAIT`` of 96
       clocks after the clean-up precharge), or 1 to 150 clocks after the
       MR60 write (exit). After the last case the full program runs on both
       ranks.
     - As for ``abort_table`` to ``abort_write_eye``, and also
       ``STATUS.LAST_STATUS`` ``ABORTED``, ``STATUS.BUSY`` low and no
       ``STUCK`` within ``CLEANUP_TIMEOUT`` (4,096) clocks of the write plus
       the polling interval, no ``TIMEOUT`` or ``STUCK`` interrupt, and
       ``STEP_STATUS`` ``OK`` and ``ABORTED`` on the enabled rank only. The
       order checker checks that cleanup issues nothing but the precharge of
       an open row and the whole exit range. The specification gives
       ``FAIL_INFO`` no value for an aborted program step, so it is not
       checked here. In ``abort_exit`` the leveling, gate and eye steps have
       ended their body, so instead of the restore every code after cleanup
       and after the next window equals the code seen at the ports just
       before the write, ``STATUS.DIRTY`` is clear, the step has moved at
       least one code from its start, and every lane result of an eye step
       is failed or centred on the lane's kept code.

   * - ``settle_stop_reads``
     - A table step and settle on rank 0 with ``SETTLE_CFG.ROUNDS`` 200 and
       the port always ready, so settle's MRRs are accepted back to back.
       ``CTRL.ABORT`` after 3, 10, 26, 41, 57 and 78 settle reads, and after 3
       under backpressure. Then ``STEP_TIMEOUT`` set to the clocks from the
       ``START`` write to settle's first read plus 6, 22 or 39.
     - With ``W`` the clock in which the ``ABORT`` write completes, the step
       ends in ``W + 1`` and no command is first presented after it. A
       timeout ends settle no earlier than ``STEP_TIMEOUT`` clocks after the
       table step's end and no later than ``STEP_TIMEOUT`` clocks after
       settle's first read, and no command is first presented after the
       clock in which it ends. ``LAST_STATUS`` ``ABORTED`` or ``TIMEOUT``.
   * - ``abort_exit_range``
     - One table step on rank 0 with a precharge of all banks as its entry
       range and two MRWs with ``WAIT`` 0 (MR2 = 0, then MR25 = 0) as its
       exit range. ``CTRL.ABORT`` is written 0 to 27 clocks after the
       ``START`` write with the port always ready, and 0 to 7 clocks after
       it under backpressure, one run per offset, each run started again
       after the last one's cleanup.
     - A range whose last MRW, its last entry, was accepted by ``W`` has run
       to its end and is not sent again. A range stopped after its first MRW
       is sent again from its first entry, and a range not yet begun is sent
       once by cleanup. An abort before the step begins sends nothing. An
       MRW accepted in ``W + 1`` or held across it by backpressure may count
       either way, because the specification leaves that clock open. Runs
       that stop before, inside and after the range must all occur.
   * - ``table_fields``
     - 24 rounds of a table step on both ranks with 19 entries over entry,
       mid and exit ranges, two of which wrap past entry 31. Types are drawn
       from ``ACT``, ``RD``, ``WR``, ``PRE``, ``MRW``, ``MRR`` and ``WAIT`` in
       a legal bank order, every field that the type ignores and every bit
       outside the fields holds random values, and ``WAIT`` is 0 to 40.
       The last twelve rounds run under backpressure.
     - Every word reads back as its fields, other bits 0. Per rank the port
       presents exactly the table's commands in order: rank, ``ACT`` bank and
       row, ``RD`` and ``WR`` bank and column, ``WR`` data 0, ``PRE`` bank and
       column 0 or bank 31 and column 0x400 with ``PRE_ALL``, ``MRW`` address
       and data, ``MRR`` address, nothing for ``WAIT``. Each command of a
       range is first presented no earlier than its predecessor's acceptance
       plus one, its ``WAIT`` and the ``WAIT`` entries between them. Each
       ``MRR_VALUE`` slot holds the value that the last ``MRR`` into it read.
   * - ``stop_probe_table``, ``stop_probe_latency``, ``stop_probe_level``,
       ``stop_probe_gate``, ``stop_probe_read_eye``, ``stop_probe_write_eye``,
       ``stop_probe_settle``
     - Rank 0 on the clean channel (no skew, no jitter, no feedback noise)
       with every code preset at its channel value, one read of one pass per
       position and one strobe or gate read. A clean-up table step, then the
       step under test with its standard ranges and an exit range of a marked
       MRW (``WAIT`` 2) and the MRW that ends its training mode, or settle
       with 4 rounds of 16 reads, in which no lane fills a measurement, so
       that settle moves no code and requests no window. The table step opens
       a row with ``WAIT``
       entries around its reads, and the read-eye and gate steps use
       ``PAT_RD``. A run without a stop gives the timeline of the ready port.
       ``CTRL.ABORT`` then lands on stop clocks taken in this order until the
       clocks of their runs would pass 600,000: every clock of a program
       shorter than 600 clocks, or else of the first 160 clocks after the
       clean-up step, every clock from 2 before the exit range to 12 after
       it, the request of the final window, the last compare, every fourth
       clock to 3 after the program ends, 4 clocks between, clocks up to 10
       from the final window request and the last compare, and the rest.
       The eye steps (about 23,000 clocks) reach the third group only in
       part. ``STEP_TIMEOUT`` lands on the same clocks, one run each, and 6
       runs of either stop at random clocks, three of them in the first
       stretch, run under backpressure, refresh and late grants.
     - The step that the stop lands in ends in ``W + 1`` (``ABORT``) and has
       ``ABORTED`` or ``TIMEOUT``, earlier entries ``OK`` and later ones
       none, and the interrupt bit set. A settle stop writes no entry, and a
       timeout or a settle stop names the step (``END`` for settle) and the
       rank with item 0 in ``FAIL_INFO``. A stop between steps or after the
       program is followed by no command. After a step stop the only
       commands first presented after the stop clock are the precharge of a
       row left open (its bank, column 0, no earlier than the last
       command's ``WAIT`` and the compare of the last read), then the whole
       exit range unless it has run to its end, then the rest of an
       oscillator measurement that has begun, where a command first
       presented in the stop clock may be the step's or cleanup's. After a
       stop that follows the write eye's exit range and comes before the
       measurement's first command, either nothing or the whole measurement
       is sent.
       ``phyupd_req`` is 0 from the second clock after the stop, the block
       idle, not stuck, out of every training mode with no row open. After
       the next window the codes equal their values at the step's start when
       the stop came before the last compare, the final codes when it came
       at or after the request of the final window, and one of the two
       between them. The final codes are those of the reference run for the
       leveling and gate steps, and the lane results for the eye steps,
       because lanes outside their eye show random bits that can pass a
       position. The latency step always restores.
   * - ``exit_range_probe``
     - One table step on rank 0 with an entry range of a precharge of all
       banks and an MRW, and one of seven exit ranges: one MRW, two MRWs, an
       MRW, MRR and MRW with ``WAIT`` 3 and 2, ``ACT``, ``RD``, ``WR`` and
       ``PRE`` with the last ``WAIT`` 4, an MRW followed by a ``WAIT`` entry,
       a range that starts with a ``WAIT`` entry and holds another, and
       ``ACT``, ``RD``, ``PRE`` and a ``WAIT`` entry. ``CTRL.ABORT`` lands in
       every clock from the ``START`` write to 3 clocks after the program
       ends, ``STEP_TIMEOUT`` takes every value up to the program's length,
       and four ``ABORT`` runs per range run under backpressure.
     - As for the stop probes. The exit range is sent again from its first
       entry when it was stopped part way or had not begun, and never once
       its last entry was taken before the stop clock. A command is taken
       when it is accepted. When the last entry is a ``WAIT`` entry after a
       command with ``WAIT`` ``w`` accepted in clock ``A``, that entry starts
       in ``A + 1 + w``, so the range is sent again for a stop before that
       clock and not for one after it. A stop in ``A + 1 + w`` may go either
       way, as a command presented in the clock in which a step ends may be
       the step's or cleanup's.

Restart, abort and meeting requests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests run the tracking-test channel with one step of jitter, controller
traffic and grants every 8,000 clocks, under the read and write ramp of one
step per 4,000 clocks once tracking runs. From the write that restarts
tracking until the hand-off the controller grants at once, because settle
needs a training window per round. Every restart is checked as in
``track_stop`` and also against its settle reads as in ``settle_offset``. The
watch of these tests fails any clock in which a tracking window is open while
``STATUS.TRACKING`` is 0.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Test
     - Stimulus
     - Checks
   * - ``track_restart_drain``
     - Full program on both ranks, settle and tracking. ``CTRL.TRK_EN`` is
       cleared as the first count read (MRR to MR46) of an oscillator
       measurement is accepted, and set again by the next APB write, each
       write without an idle gap. The write is retried at a later measurement,
       up to eight times, when ``STATUS.TRACKING`` has already fallen.
     - ``STATUS.TRACKING`` is still 1 when ``TRK_EN`` is set again.
       ``STATUS.BUSY`` rises only after the measurement's last count read,
       and the first settle read follows it. No measurement starts after the
       clear and no tracking or firmware request rises before the hand-off.
       Settle (``TRK_STATUS`` state 2, a training window) hands over with
       ``PROG_DONE``, ``SETTLE_OK`` and no ``ITEM_FAIL``, then 40,000 clocks
       of tracking within the tracking target with at least four tracking
       windows.
   * - ``abort_settle``
     - Table, read eye and write eye on both ranks. After 192 settle reads
       the read centres move 3 steps, so that later rounds still move codes,
       the controller withholds its grants, and ``CTRL.ABORT`` is written 16
       clocks after settle has raised a request. This is done once in the
       settle of the ``START`` and once in the settle of a restart. Between
       the two, ``TRK_EN`` is set while idle and the program is run again.
     - The step ends in the clock after the write, ``STATUS`` idle with
       ``LAST_STATUS`` ``ABORTED``, ``TRK_STATUS`` state 0, ``ABORTED`` and no
       ``TIMEOUT``, program entries ``OK`` and no further status, the request
       withdrawn and no settle shadow write presented after the abort. Nothing
       starts for 2,000 clocks, also after ``TRK_EN`` is set with no tracking
       since the ``START``. ``STATUS.DIRTY`` while settle codes are pending,
       and after the next (firmware) window every read and write code equals
       the last shadow write of the tracking unit since the program's last
       step ended (or its code at that step end, when there is none), the
       other codes unchanged.
       The restart after the second abort hands over and tracks within the
       target for 24,000 clocks.
   * - ``abort_settle_traffic``
     - Table, read eye and write eye on both ranks with settle and tracking.
       ``CTRL.ABORT`` is written as soon as a settle pattern read is accepted,
       after 16 to 192 settle reads drawn from the seed, and in a second run
       as soon as a settle window is acknowledged after those reads, the read
       centres having moved 3 steps when the reads were in. A third run hands over.
     - The write completes with reads outstanding, or with the window still
       open. Then the checks of ``abort_settle``, ``FAIL_INFO`` naming step
       ``END``, and every rank out of its training modes with no row open.
       The third run ends its program ``OK`` and hands over to tracking.
   * - ``abort_track``
     - ``CTRL.ABORT`` while a tracking request waits for its acknowledge, then
       while a tracking window is open, each retried up to eight times until
       the write completes in that state. Then a stop and a restart.
     - The abort is ignored: no step end, no withdrawal, ``STATUS`` still
       tracking with its ``LAST_STATUS``, ``STEP_STATUS`` unchanged, no
       ``ABORTED``. Tracking stays within the target for 24,000 clocks, and
       the restart hands over and tracks within the target.
   * - ``stop_precharge``
     - ``CTRL.ABORT`` at four points of a table step that opens a row and
       reads it with ``WAIT`` values of 25 to 70 clocks, three points of
       read-eye traffic with ``PAT_RD`` set and 32 reads per pass, three of
       write-eye traffic, and three of the settle votes of the tracking unit
       with ``PAT_RD`` set. Ranks alternate, with 70 % ready and strict rows.
     - The first command that a stopped job presents after the stop is a PRE
       of its open row, presented no earlier than the ``WAIT`` of the last
       accepted command allows and after the clock in which the last read is
       compared, as the specification gives them from the table and the
       channel's latency. The row is closed and ``LAST_STATUS`` is
       ``ABORTED`` after each run. Every table point is held back by a
       ``WAIT``, and every read-eye and settle point by reads in flight.
   * - ``stop_apply_withheld``
     - After training and a stop, oscillator ranges that open a row in bank 9
       before the run code and close it after the counts. A code-window write
       and ``CTRL.APPLY`` with grants withheld, then tracking started by an
       empty program without settle and a read ramp of one step per 1,000
       clocks. Grants return when a quarter of the lanes have a read target
       more than 2 steps from their code, or after 60,000 clocks, so that the
       firmware window leaves codes pending. Once an oscillator job has
       opened its row, grants stop for good and ``TRK_EN`` is cleared.
     - ``phyupd_req`` 0 from the second clock after the write completes
       until the stop has completed, ``STATUS.TRACKING`` clear within 20,000
       clocks without any grant, the row closed by then and ``APPLY_DONE``
       still clear. The firmware request raised again with ``phyupd_type`` 2
       within 2,000 clocks of the stop. With grants back, ``APPLY_DONE`` set,
       the written code on the port and ``STATUS.DIRTY`` clear. A stopped
       job's precharge is checked as in ``stop_precharge``.
   * - ``track_requests``
     - ``CTRL.APPLY`` while tracking. ``TRK_EN`` cleared while a tracking
       window is open, followed at once by ``START`` with ``TRK_EN``. Then a
       restart with ``APPLY`` and ``START`` written during its settle.
     - No firmware request and no ``APPLY_DONE`` from either ``APPLY``, and
       tracking windows go on. Both ``START`` writes complete with
       ``pslverr``, the first one before ``STATUS.TRACKING`` falls, and
       ``TRK_EN`` stays clear after it. The stop ends within 20,000 clocks and
       nothing starts for 2,000 clocks after it. The restart hands over as
       above and tracks within the target for 24,000 clocks.

Parameter corners
~~~~~~~~~~~~~~~~~

The test target also builds the testbench at the corners of the tested range
and runs one full-training test in each build. These training corners define
``GLY_TRAINING_ONLY``, so they hold the leveling, target and gate probe
classes of tests only. Each run trains two seeded channels in the whole target
envelope with the full program (table, latency, leveling, gate, read eye over
16 Vref points, write eye) on every rank, and applies the checks of the
centring tests: every read point within 2 steps and every write point within 3
of the channel's true centre, Vref by the model's choice, write DQS and gate
codes on the channel's values.
``corner_one_rank`` then runs the four channels of
``gate_glitch_intermittent`` on its build.

The tracking corner ``corner_one_rank_ramp`` is built at the size of
``corner_one_rank`` with ``GLY_RAMP_ONLY`` defined, which leaves out every
class of tests but its own. It runs ``track_restart_ramp_grid``,
``track_restart_ramp_prompt``, ``track_restart_ramp_grid_one_step``,
``settle_ramp_grid`` and ``settle_ramp_grid_one_step`` one after another on
two channels each, with the checks of those tests, and fails when any of
them fails.

========================  =====  ======  ==========  ======
Test                      Ranks  Groups  Group bits  Fine
========================  =====  ======  ==========  ======
``corner_one_rank``       1      4       4           6
``corner_one_rank_ramp``  1      4       4           6
``corner_four_ranks``     4      4       4           6
``corner_four_groups``    2      4       4           6
``corner_eight_bits``     2      4       8           6
``corner_fine5``          2      4       4           5
``corner_fine7``          2      4       4           7
========================  =====  ======  ==========  ======

Sequencer unit testbench
~~~~~~~~~~~~~~~~~~~~~~~~

``make unit-seq`` runs the cases below at two ranks of 20 groups of 4 bits
(``FINE_W`` 6) and at one rank of 4 groups (``FINE_W`` 5), with the models
of "Sequencer unit testbench" in the testbench description. Unless a case
says otherwise, the compare model's ``idle`` trails a read by two clocks,
every enabled rank runs the program and the engines end every step ``OK``.
The full program is a table step, a latency step, leveling, gate, read eye
and write eye.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Stimulus
   * - ``table_ranges_lag1``, ``table_ranges_lag2``
     - Two table steps with a read at the end of every range, one range
       wrapping, ``idle`` trailing by one or two clocks.
   * - ``eye_positions_lag1_reads1`` to ``eye_positions_lag2_reads3``
     - A table step and a read-eye step, one or three reads per position.
   * - ``all_kinds_lag1``, ``all_kinds_lag2``
     - The full program, two reads per position. The first six training
       windows apply nothing and the shadow port refuses one clock in three.
   * - ``item_fail``
     - Read eye, write eye and gate end ``ITEM_FAIL`` with one failed group
       each, then a table step.
   * - ``leveling_step_fail``, ``write_eye_step_fail``, ``latency_step_fail``,
       ``unknown_step``
     - A step ends ``STEP_FAIL`` (the latency step with 7 arrived lanes) or
       has type 7, with further steps after it.
   * - ``leveling_empty_mid``
     - A leveling step with a mid range of no entries.
   * - ``full_program``
     - Eight table steps and no ``END``, rank 0 disabled in the two-rank
       build.
   * - ``settle_only``, ``settle_not_settled``
     - Settle without tracking, settled after three rounds or not settled.
   * - ``tracking_without_settle``, ``settle_tracking_restart``,
       ``restart_while_stopping``
     - Tracking after the program, with or without settle. An abort while
       tracking, a stop, and a restart after the stop or while it drains.
   * - ``abort_table`` to ``abort_write_eye_baseline``
     - The full program with ``CTRL.ABORT`` in the table step's mid range,
       at the third latency job, during the second latency phase's shadow
       writes, at the first fine leveling job, at the gate's first position
       request, at the second read-eye job, at the write eye's second window
       request and at its baseline request.
   * - ``abort_between_steps``, ``abort_settle``, ``abort_idle``,
       ``abort_in_cleanup``
     - Abort after the second step end, after the second settle round,
       before any start, and twice two clocks apart.
   * - ``abort_exit_delay0`` to ``abort_exit_delay10``
     - A table step with a five-entry exit range, ``CTRL.ABORT`` 0 to 10
       clocks after the exit range's job is accepted, from the range's first
       command to past its last.
   * - ``timeout_read_eye``, ``timeout_latency``, ``timeout_window``,
       ``timeout_settle``
     - ``STEP_TIMEOUT`` of 600 clocks (1,200 for settle) with the eye engine,
       the latency evaluation, the update unit or settle never answering.
   * - ``timeout_with_abort``
     - An abort in the clock in which a gate step times out.
   * - ``timeout_settle_start``
     - Settle alone with a ``STEP_TIMEOUT`` of 1 clock, which ends it in the
       clock in which the tracking unit starts it.
   * - ``stuck_cleanup``
     - ``CLEANUP_TIMEOUT`` of 200 clocks. The controller takes no job after
       the first one, an abort follows 4 clocks later, and the controller
       takes the presented job 20 clocks after ``STATUS.STUCK``.

Every case applies every check below.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Check
     - Expected from
   * - Jobs in order with kind, rank, table range, strobe and gate-read
       count, and a pattern restart on the first pattern job of a step only
     - The program and the engine plans. A table step runs entry, mid and
       exit, a latency step eight latency jobs, leveling the mid range as a
       position
   * - A presented job stays unchanged until accepted
     - "Command injection" in the interface specification
   * - No job, position request or training window request while a read is
       not compared, no position request while the engine is busy
     - The compare and engine models
   * - A position's job only after a window that left nothing pending
     - The update model
   * - Every step end with its status, rank, entry and type, the item-fail
       and step-fail events, group failures and ``FAIL_INFO``
     - The program, the model settings and "Step program"
   * - Latency job ``p`` at phase ``p`` with every read code of the rank
       applied at ``CENTRE + p * 2^(FINE_W-3)``, the finish after eight jobs
       and their compares, the read codes back at their values at the step's
       start when the step ends
     - "Latency step"
   * - A baseline request for the step's rank after the exit range of a
       write-eye step that ends ``OK`` or ``ITEM_FAIL``, and the step end
       after the measurement
     - "Write loop"
   * - ``ABORTED`` in the clock after the abort, ``TIMEOUT`` ``STEP_TIMEOUT``
       clocks after the first clock in which the status shows the step (for
       settle, after its start), abort winning over a timeout
     - "Timeout, abort and cleanup"
   * - In cleanup the window request withdrawn in the next clock and not
       raised again, a running job stopped, only the presented job and the
       step's exit range run, the engine aborted once when it is running,
       the latency step's read codes written back as pending shadow codes,
       ``STATUS.STUCK`` within two clocks of the bound, one program end
     - "Timeout, abort and cleanup"
   * - Settle after the last step, busy throughout, its windows of training
       type and only while the tracking unit is idle. At hand-off one program
       end and tracking. Tracking falls only when the tracking unit and the
       window are idle. A restart runs settle again
     - "Settle step", "Operation", "Stopping and restart"
   * - Abort ignored while idle, during cleanup and while tracking
     - "Timeout, abort and cleanup"

Measurement sweeps
------------------

The sweep targets run tests of the list on further channels and ramp phases
and print their figures. They are not part of the continuous integration. A
run that misses a target still gives its figures, and a sweep fails only when
a run leaves none to read. Every log is placed under ``build/sweep/<set>``,
and ``SWEEP_PARALLEL`` (2 by default) sets the number of runs at a time. With
``SWEEP_OPTIONS=--resume`` a run whose log holds a verdict of the same command
on the same testbench is not repeated, and ``scripts/sweep.py <set> --report``
prints the tables again from the logs.

The sweeps choose channels and ramps through plusargs. Without them every
test runs as described above.

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Plusarg
     - Tests
     - Effect
   * - ``+SEED=n``
     - ``centring_0`` to ``centring_9``
     - Channels ``40 * (n - 1) + 1`` to ``40 * n``. At the default seed the
       ten tests hold channels 1 to 40.
   * - ``+VREF_COUNT=n``, ``+VREF_NOMINAL=i``
     - Tests with the full program
     - ``n`` Vref points 3 codes apart with point ``i`` nominal. The
       nominal point stays at code 64, as point 8 of the default list.
   * - ``+CHANNEL=n``
     - Tests that draw the tracking channel
     - The channel is drawn from seed ``n``. The controller and the lane
       patterns keep the run's seed.
   * - ``+RAMP_DIR=-1``
     - ``track_target``
     - Falling ramp. The read and write skews are mirrored, so that every
       centre keeps 104 steps above code 0. Read lanes up to 0.75 UI above
       the centre can then leave the alignment rule's prediction open by one
       beat late, which the test reports as an error although the block
       picks the channel's latency.
   * - ``+RAMP_DELAY=d``
     - ``track_target``
     - The ramp starts ``d`` clocks after hand-off, and its 400,000 clocks
       are sampled from then on.
   * - ``+RAMP_PHASE=p``
     - ``track_target``
     - Grants on the fixed 8,000-clock grid of the ramp tests, laid so that
       the ramp starts ``p`` clocks after a slot, instead of grants at least
       8,000 clocks apart.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Target
     - Runs
   * - ``make sweep-centring``
     - ``centring_0`` to ``centring_9`` at seed 2 (channels 41 to 80).
   * - ``make sweep-centring-field``
     - The same channels with eight Vref points and point 5 nominal.
       ``TRAFFIC.N`` 4, ``PASSES`` 3 and ``WINDOW.ERR_THRESH`` 0 are those
       of the centring tests.
   * - ``make sweep-tracking``
     - ``track_target`` on channels 101 to 124, each with a rising and a
       falling ramp. The delay (0 to 8,000 clocks) and the phase (0 to 7,999
       clocks) of every run are drawn from a fixed seed and printed.
   * - ``make sweep-scenarios``
     - ``track_traffic_gap``, ``track_late_grant``, ``track_traffic_mix``
       and ``track_ramp_late`` on channels 201 to 206.

Each sweep prints one row per channel, or per run of a tracking test, with
the worst read and write figure and for the centring tests the lane. For
``track_ramp_late`` a row is one of its four ramps. The summary gives per
scenario the least, median and worst magnitude over the rows and the number
of rows over target (2 steps read and 3 write for centring, 3 for tracking).

Cover points
------------

Every cover point is a named cover property in a bound checker, and
``make coverage`` reports it from the coverage data of each test that must
reach it.

.. list-table::
   :header-rows: 1
   :widths: 28 16 30 26

   * - Cover point
     - Property
     - Where it is counted
     - Test that must reach it
   * - carry from fine into coarse
     - ``c_carry``
     - ``gly_chk_carry`` (``carries``)
     - ``read_eye``, ``straddle``
   * - command held by backpressure
     - ``c_cmd_stall``
     - ``gly_chk_handshake`` (``stalls``)
     - every test
   * - ledger holding every read of a pass (``N`` = 8)
     - ``c_ledger_pass``
     - ``gly_chk_ledger`` (``deepest``)
     - ``read_eye``
   * - window closed early by the controller
     - ``c_early_close``
     - controller model, ``IRQ_STATUS.ACK_DROP``
     - ``early_close``
   * - window request withdrawn
     - ``c_withdraw``
     - controller model
     - ``grant_timeout``, ``abort_pending``
   * - step timeout
     - ``c_timeout``
     - ``gly_chk_progress`` (``timeouts``)
     - ``grant_timeout``, ``stuck_cleanup``, ``timeout_vref``
   * - stuck cleanup
     - ``c_stuck``
     - ``gly_chk_progress`` (``stucks``)
     - ``stuck_cleanup``
   * - eye across a UI boundary
     - ``c_straddle``
     - lane results
     - ``straddle``, ``write_straddle``
   * - group with no live lane
     - ``c_group_dead``
     - ``GROUP_FAIL``
     - ``dead_lane``
   * - results read meeting an engine write
     - ``c_result_clash``
     - ``apb_conflicts``
     - ``apb_conflicts``
   * - W1C in the cycle of its event
     - ``c_w1c_event``
     - ``apb_conflicts``
     - ``apb_conflicts``

A test that does not reach its cover point fails.

Code coverage
-------------

The unit testbenches and the default top-level testbench are built with
Verilator line and branch coverage of the design and with the cover
properties on (``dv/coverage/coverage.f``). Lines under ``dv/`` carry no
coverage points. ``make test`` therefore leaves one coverage data file beside
the log of every test of the list and of every unit build, and
``make coverage`` only merges and reports them. The corner builds have no
coverage, and none of their runs is read. A unit build with coverage off
(``make unit-<name> UNIT_COVERAGE=0``, as the mutant rows run it) is placed
under ``build/unit-nocov`` and is not read either.

A point is hit when any run hits it in any instance and at any build size.
Verilator counts a branch for each arm of an ``if`` and of a conditional
operator, and a line point for each block and each ``case`` item. Code in a
generate branch that no build elaborates has no point, so it is not counted.

The target is 90% of the lines and 90% of the branches of the design, taken
over all units together. The figures are also given per unit and per file.
An uncovered point is either reached by a test or excluded in
``dv/coverage/exclusions.tsv``. Each exclusion gives the file, the lines (a
number, a range or a pattern found on the line), the kind of point with an
optional arm (``branch:if``) and the reason. An exclusion that matches no
point, or an excluded point that a run hits, fails the target.

``make coverage`` also fails when the data of a test or a unit is missing,
older than a design file or than the start of the last ``make test``, or has
a line it cannot parse, when ``verilator_coverage`` counts the merged points
differently, and when a cover point is missed. The reports are written to
``build/coverage``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Report
     - Contents
   * - ``summary.txt``
     - Lines and branches hit per unit, in total and per file
   * - ``missed.txt``
     - Every point that no run hit
   * - ``exclusions.txt``
     - Every exclusion with the number of points it removes and its reason
   * - ``cover_points.txt``
     - Every cover point with the tests that reached it
   * - ``annotated/``
     - The design sources annotated with their counts

Synthesized netlist
-------------------

``make netlist`` runs outside the continuous integration as a release check.
It synthesizes the layout build (``RANKS`` = 1, ``GROUPS`` = 4,
``GROUP_BITS`` = 4, ``FINE_W`` = 6, other parameters at their defaults)
with the synthesis step of the OpenROAD flow into ``build/netlist`` and runs
two checks on the netlist. The synthesis fails if its log reports a net with
conflicting drivers, and that netlist is deleted. The flow keeps the
hierarchy while it reads the design, so an interface member that two modules
drive is tied off there, although every simulation of the RTL is correct.

Icarus simulates the netlist with the platform's cell models (the ``RVT``
libraries and ``empty.v``) and the fakeram simulation model, starting from X
(``dv/netlist/gly_net_reset_tb.sv``). The outputs must still be unknown
before the first clock edge, which shows that the run starts from X. Reset
is then held for 16 clocks with every input at 0 and the controller ready.
From the last clock of reset and for 64 clocks after it, every bit of
``cmd_valid``, ``phyupd_req``, ``pready``, ``pslverr``, ``irq`` and of the
nine code ports must be 0 or 1.

The ``smoke`` test then runs on the netlist in the top-level testbench, built
by Verilator at the same size. Verilator reads no UDP tables, so this build
takes the combinational cell models without them and a plain model of the one
flop cell that the netlist uses (``dv/netlist/gly_net_flops.v``). It is
two-state, so X is checked by the Icarus run only, and like the RTL runs it
starts every flop and memory word from a random value. The window, ledger,
handshake, progress and cover checkers observe interfaces inside the top level
and are left out, as is ``gly_chk_order``. ``gly_chk_carry`` and
``gly_chk_step`` are bound to the ports in the testbench, and the test counts
their failures. The other tests read checker counters or internal state and
are not built for the netlist.

Design review cases
-------------------

Every case of the design review names the tests or make targets that
exercise it. The tracking invariants of those cases are also checked by
``gly_chk_carry`` and ``gly_chk_step`` in every test.

Mutants
-------

``make mutants`` checks that the tests catch one-line faults in the RTL. The
faults are deliberate test bugs. Each row of ``dv/mutants/mutants.tsv`` is
applied to its own copy of the tree under ``build/mutants/<id>``, never to
the product, and that copy runs the row's catching test only, or the row's
equivalence proof where ``dv/mutants/proofs.tsv`` names one. Rows run in
parallel, ``JOBS`` at a time (fewer when memory is short, 3 GB a job). The
rows with a top-level test start first because each of them builds a
testbench of the whole block, and they share the cores as compile threads.
Every other row compiles with the cores divided by the jobs.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Column
     - Contents
   * - ``id``
     - Row number. A number is never reused.
   * - ``unit``
     - Unit whose files hold the line (``gly_<unit>.sv`` and
       ``gly_<unit>_*.sv`` in ``rtl/gly.f``).
   * - ``file``, ``line``
     - Where the text was last found.
   * - ``class``
     - ``control`` or ``data``.
   * - ``old``, ``new``
     - The line before and after the fault.
   * - ``test``
     - ``unit:<name>:<config>`` runs ``make unit-<name>`` on one
       configuration of the unit testbench, built without coverage
       (``UNIT_CONFIG=<config> UNIT_COVERAGE=0``). The configuration is one
       that a run has shown to catch the row. ``unit:<name>`` runs every
       configuration. ``top:<a>+<b>`` runs
       ``make run-<a>`` and then ``make run-<b>`` on a testbench built
       without coverage. ``train:<a>`` does the same on a build with
       ``GLY_TRAINING_ONLY`` defined, which holds the smoke test and the
       leveling, target and gate probe classes only.
   * - ``context``
     - The nearest code line above, which tells repeated lines apart.

``scripts/mutants.py draw <unit> <count> <test>`` adds rows for a unit. It
shuffles the unit's candidate lines with ``shuf`` on a fixed seed, picks the
fault from a fixed list of operators and splits the rows between control and
data lines so that the table stays at half control lines. Rows are only
added. A row leaves the table only when it does not build or its line is
gone, and the commit that removes it gives the reason.

Before a run, every row's old text is looked up by content, white space
ignored, in the unit's files. Text that has moved, also into another file of
the unit, updates the row's ``file``, ``line`` and ``context`` in the table.
Text that occurs more than once is matched on its ``context`` first and then
on the distance to the recorded line.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Verdict
     - Meaning
   * - ``killed``
     - The test failed: a failed count, a ``FAIL`` line, an assertion or the
       testbench watchdog.
   * - ``proved equivalent``
     - The row's equivalence proof passed.
   * - ``waived``
     - The test passed and ``dv/mutants/waivers.tsv`` waives the row.
   * - ``survived``
     - The test passed.
   * - ``no-build``
     - Verilator or the C++ compiler stopped.
   * - ``timeout``
     - The wall-clock limit of the row was reached (``--timeout``, 2,400 s
       by default).
   * - ``error``
     - The test exited with an error but printed no test failure, the build
       does not hold the test, or the test kind is unknown.
   * - ``line-gone``, ``ambiguous``
     - The old text is not found, or is found more than once without a
       context or distance to choose by.
   * - ``proof-fail``, ``proof-unknown``, ``proof-error``, ``no-proof``
     - The row's proof did not pass, did not decide, or is missing.

Only ``killed``, ``proved equivalent`` and ``waived`` pass. The target fails
on every other verdict, a survivor that is neither proved nor waived among
them, and the summary counts the three passing verdicts apart. A row with a
proof is resolved without a test. Each line of ``dv/mutants/proofs.tsv``
gives the row, its proof and the reason. A waiver is for a survivor that has
neither a catching test nor a proof. At most two rows are waived, each with
its reason in ``dv/mutants/waivers.tsv``, and none is waived at present.

=====  =========================================  ==============================
Row    Proof                                      Method
=====  =========================================  ==============================
8      ``dv/mutants/eqy/cmd_pairs_last.eqy``      eqy, one rank of two groups
12     ``dv/mutants/eqy/cmp_lat_lanes.eqy``       eqy, eight lanes
15     ``dv/mutants/equiv/eye_finishing.sby``     SymbiYosys k-induction, below
28     ``dv/mutants/equiv/lvl_restore_wait.ys``   yosys equivalence passes, below
=====  =========================================  ==============================

An eqy proof reads the tree's ``rtl`` as gold and the mutated copy as gate.
Its sat strategy (the yosys equivalence passes with five clocks of history)
closes every partition of both rows, and abc pdr takes any partition that
it leaves open.

Rows 21 and 23 are caught by the sequencer unit testbench (see "Sequencer
unit testbench"). With the fault of row 21, the gap is not reloaded at a
job's ``done``, so ``idle`` is sampled in the clock after it. The runs with
the two-clock trail then see jobs and position requests ahead of uncompared
reads. With the one-clock trail of ``gly_cmp`` the faulty copy passes.
Because ``gly_cmp`` clears ``idle`` in the clock after a read is accepted,
the fault only makes the sequencer go on two clocks earlier at the top
level, after a job whose reads have all been compared. This follows from the
design and was not measured, and no top-level test checks that timing.

Row 23 drops the settle start of a restart that is requested while a stop of
tracking drains. The hand-off controller then waits in settle for a tracking
unit that was never started, and ``restart_while_stopping`` sees neither a
settle start nor a program end. No top-level test sets ``CTRL.TRK_EN`` again
before a stop has completed.

Rows 15 and 28 change the reset value of a flag that is always written
before it is read (``finishing`` in ``gly_eye``, ``restore_wait`` in
``gly_lvl``). They are proved equivalent with the yosys equivalence passes,
not with eqy, because eqy cuts its partitions at the matched state registers
and starts unmatched registers from free values, so it cannot show that a
flag's value after reset is never read. For these two the runner renames
the modules of the mutated unit with a ``_mut`` suffix and runs the script
on the tree (``gold/``) and the renamed copy (``gate/``). Every
signal of the same name, every port among them, is matched except the
changed flag (and, in ``gly_eye``, its name at the Vref port). Both proofs
hold for copies that leave power-up in the same state.

.. list-table::
   :header-rows: 1
   :widths: 10 35 55

   * - Row
     - Build
     - Method
   * - 28
     - Default parameters
     - ``equiv_simple`` with two clocks of history proves every match. The
       flag is read only after the halt drop in the restore state, which
       writes it in both copies. About 40 s.
   * - 15
     - Two ranks, 16 groups of 4 bits, ``FINE_W`` 6
     - The gold side drives every matched signal, and SymbiYosys proves by
       k-induction of depth 6 that each gold and gate pair agrees and that
       the two flags differ only while the engine is idle or restoring
       (``gly_eye_flag_rule.sv``). A bounded history does not suffice here,
       because the engine can wait in its ready state for any number of
       clocks. The base case starts both copies from zero. About 75 s.

The group count of row 15 is a power of two because at 20 groups the
induction reaches unreachable states with a group index past the arrays,
whose reads the two copies resolve differently. The row 28 script fails rows
25, 26 and 27 and a copy in which the halt drop clears ``restore_wait``. The
row 15 file finds counterexamples for row 14 and for a copy in which a step
start sets ``finishing``, and does not close on rows 13 and 16. A proof that
fails, does not decide or runs out of time fails the target.
