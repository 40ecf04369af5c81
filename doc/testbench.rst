Gully-PHY testbench
===================

The top-level testbench ``gly_tb`` places the block (``gly_top``, instance
``dut``) between three behavioural models. The controller model
(``gly_ctrl_model``) owns the command port and the update handshake. The DRAM
model (``gly_dram_model``) keeps mode registers, rows, written bursts and the
read training pattern of every rank. The slice model (``gly_slice_model``)
stands for the channel and the analog slices. It turns DRAM bursts and the
block's codes into ``rd_dq``, ``rd_edge``, ``rd_dqs``, ``rd_valid``,
``rd_rank`` and ``wl_fb``, and turns write data into what the DRAM captures.

The physics of the channel is held in one object of class ``gly_chan``. The
slice and DRAM models read it at every burst, and tests read the same object
for expected values, so expected centres never come from the design. The
controller model is configured through one object of class ``gly_ctrl_cfg``.
Both classes and the model link types are in ``gly_tb_pkg``.

::

                  APB              cmd                  cmd
   firmware  ----------->  dut  ---------> controller ---------> DRAM
   tasks                   ^ |  <--------- model      ---+        model
                           | |  phyupd_ack               | cmd,    | read
                           | |                           | wdata   | bursts
                           | +------ codes ------------> slice <---+
                           +-------- rd_*, wl_fb ------- model

Building and running
--------------------

From the repository root::

   verilator --binary --timing --assert -Wno-fatal -f rtl/gly.f -f dv/dv.f \
     --top-module gly_tb -Mdir build/tb/obj -o gly_tb
   build/tb/obj/gly_tb +TEST=smoke +SEED=1

``dv/dv.f`` sets a 1 ns / 1 ps timescale, lists the models and the testbench,
and pulls in ``dv/ver.f`` (reference model, bound checkers and tests). Smaller
builds are made with ``-GRANKS=``, ``-GGROUPS=``, ``-GGROUP_BITS=``,
``-GFINE_W=`` and ``-GLEDGER_DEPTH=``. The clock period is 2.78 ns.

======================  ==========  ===============================================
Plusarg                 Default     Meaning
======================  ==========  ===============================================
``+TEST=name``          ``smoke``   test to run
``+SEED=n``             1           seed of the channel, controller and APB timing
``+MAX_CYCLES=n``       5000000     watchdog in clocks
``+VERBOSE``            off         per-lane results in the smoke test
``+NO_SEAMLESS_DQS``    off         clears ``seamless_dqs`` of the channel
``+GATE_GAP=n``         1           ``GATE_CFG.GAP`` of the ``budget`` test
======================  ==========  ===============================================

``make run-<name>`` builds ``build/tb/gly_tb`` and runs one test, and
``make test`` runs the whole list. Both start every run from Verilator's
random initial state (``+verilator+rand+reset+2``), with
``+verilator+seed+`` taken from a checksum of the test name, so a failure
repeats with the same command. The models set their own outputs idle (no
command, burst, capture or feedback, no acknowledge, ready low) in an initial
block. Without that the links between the models would carry random
commands and bursts into the first clock, before any model has stepped.

The make targets compile the generated C++ through ``scripts/compile.sh``.
A generated file whose functions are all coroutines holds test processes and
is compiled at ``-O0``. In the top-level testbench and its corners this also
holds inside an output group that Verilator has filled with other code as
well. The other code is compiled at the level of its build.

=====================================================  =======
Build                                                  Level
=====================================================  =======
Top-level testbench                                    ``-O2``
Corners of the test target                             ``-O1``
Unit testbenches of cmp and trk                        ``-O2``
Unit testbenches of cmd, eye, lvl, regs, seq and upd   ``-O0``
=====================================================  =======

A run ends with exactly one line, ``TEST <name> PASSED`` or
``TEST <name> FAILED (<n> errors)``. Every error is printed as
``ERROR: <message> (clock <n>)`` by ``tb_error``. When the watchdog expires,
an error that names the watchdog is printed before the ``FAILED`` line.

Harness
-------

``gly_tb`` has the parameters of ``gly_top``. It creates ``chan`` and
``ctrl`` from the seed, hands them to the models, holds reset for 16 clocks
and calls the test. The test ``smoke`` is defined in ``dv/tb/gly_smoke.svh``.
Every other name goes to ``run_test(name)`` in ``dv/tests/gly_tests.svh``,
which is included inside ``gly_tb`` after the firmware helpers, so tests see
every signal, task and global of the harness. ``run_test`` starts the
monitors and hands the name to one process per class of tests (main path,
robustness, APB, Vref, leveling and gate, targets, gate probes, the short
preamble, table precharge and stop tests, and the classes of tracking,
settle, abort and restart tests).
Verilator emits each process as one C++ function, and keeping the classes
apart lets the compiler work on them in parallel. An unknown name is
reported as an error when every class has declined it. With
``GLY_TRAINING_ONLY`` defined only the leveling, target and gate probe
classes are built, which is how the training corners of the test target are
kept small. With ``GLY_RAMP_ONLY`` defined only the class of the tracking
corner is built, whose one test runs the restart and settle ramp tests.

==========================  =====================================
Global                      Meaning
==========================  =====================================
``longint unsigned cycle``  clocks since time 0
``int errors``              errors counted so far
``tb_error(msg)``           prints and counts one error
``gly_chan chan``           channel truth
``gly_ctrl_cfg ctrl``       controller configuration and counters
``int unsigned seed``       value of ``+SEED``
==========================  =====================================

Clock numbering follows the specification. ``cycle`` read right after a
rising edge holds the number of the clock that has just ended, so a command
seen with ``cmd_valid`` and ``cmd_ready`` at that point was accepted in clock
``cycle``. The models drive their outputs with nonblocking assignments at the
rising edge.

APB tasks
~~~~~~~~~

=====================================================  ==================================
Task                                                   Action
=====================================================  ==================================
``apb_write(addr, data)``                              write with all strobes, error on
                                                       ``pslverr``
``apb_read(addr, data)``                               read, error on ``pslverr``
``apb_write_err(addr, data, err)``                     write, returns ``pslverr``
``apb_read_err(addr, data, err)``                      read, returns ``pslverr``
``apb_access(write, addr, data, strobe, rdata, err)``  one transfer with explicit strobes
``reset_dut(cycles)``                                  holds ``rst_n`` low for ``cycles``
``wait_clocks(n)``                                     waits ``n`` rising edges
=====================================================  ==================================

Each transfer starts after a random idle gap of 0 to 3 clocks and waits for
``pready`` through any number of wait states. ``pprot`` and the write data
of a read are random. An access that waits 10,000 clocks is counted as an
error. Concurrent callers are served one after the other. The driver changes
the APB inputs at the falling edge of the clock. A test that drives the APB
inputs itself must hold ``apb_busy`` while it does.

Firmware helpers
~~~~~~~~~~~~~~~~

The helpers in ``dv/tb/gly_fw.svh`` program the block as firmware would.

===============================================================================================  ===================================
Task                                                                                             Action
===============================================================================================  ===================================
``fw_table_std()``                                                                               loads the standard command table
                                                                                                 and ``TRK_RANGES``
``fw_lane_patterns(seed)``                                                                       programs every ``LANE`` register,
                                                                                                 ``RDPAT`` and the pattern entries
                                                                                                 of the table
``fw_program(steps)``                                                                            writes ``PROG`` from a list of step
                                                                                                 types, then ``END``
``fw_program_entry(i, kind, entry, mid, exit)``                                                  writes one ``PROG`` entry with
                                                                                                 explicit ranges
``fw_table_entry(i, kind, ...)``                                                                 writes one table entry
``fw_params(n, passes, pat_rd, lat_lo, lat_hi, win_len, err_thresh, vref_nominal, vref_count)``  writes ``TRAFFIC``, ``LAT_RANGE``,
                                                                                                 ``WINDOW``, ``VREF_CFG``,
                                                                                                 ``VREF_LIST``, ``TRAIN_ROW`` and
                                                                                                 ``TRAIN_COL``
``fw_lvl_gate_params(strobes, stable, reads, fraction, pattern_length)``                         writes ``LVL_CFG``, ``GATE_CFG``
                                                                                                 and ``GATE_PATTERN`` from the
                                                                                                 channel
``fw_timeouts(step, cleanup)``                                                                   writes both timeout registers
``fw_set_latency(rank, beats)``                                                                  writes ``LATENCY[rank]``
``fw_start(rank_en, settle, track)``                                                             clears ``IRQ_STATUS``, writes
                                                                                                 ``CTRL.START``
``fw_wait_idle(max_clocks, clocks)``                                                             polls ``STATUS.BUSY``
``fw_step_status(rank, entry, status)``                                                          reads one field of ``STEP_STATUS``
``fw_group_fail(rank, groups)``                                                                  reads ``GROUP_FAIL``
``fw_read_result(rank, kind, lane, left, right, centre, status)``                                reads one ``RESULT`` word
``fw_read_code(rank, kind, index, code)``                                                        reads an active code
``fw_write_code(rank, kind, index, code)``                                                       writes a shadow code
``fw_apply(max_clocks)``                                                                         ``CTRL.APPLY``, then waits for
                                                                                                 ``IRQ_STATUS.APPLY_DONE``
``fw_preset_write_dqs(rank)``                                                                    leveled write DQS codes
``fw_preset_gate(rank, fraction)``                                                               trained receive-enable codes
``fw_preset_read(rank)``                                                                         read codes at the true centres
``fw_preset_write(rank)``                                                                        write codes at the true centres
``fw_preset_vref(rank, code)``                                                                   one Vref code for every group
===============================================================================================  ===================================

The presets take their values from ``chan`` and only write the shadow codes,
so ``fw_apply`` must follow them. ``fw_wait_idle`` counts clocks from the
last ``fw_start`` and reports an error when ``max_clocks`` pass with
``STATUS.BUSY`` still set. Code kinds are ``code_kind_e`` of ``gly_pkg``.

``fw_params`` uses defaults of 8 reads, 3 passes, MRR pattern reads, a
window of 64 cycles, an error threshold of 0 and one Vref point at index 0.
Without ``lat_lo`` the latency range starts 12 beats below the smallest
channel latency and spans 32 candidates. The Vref list is taken from the
array ``vref_points`` and the training address from ``train_bank``
(default 2), ``train_row`` (0x100) and ``train_col`` (0).

``fw_program`` gives every step type its standard ranges.

==============  ======================  ======================  =================
Step            Entry range             Mid range               Exit range
==============  ======================  ======================  =================
``TABLE``       ``range_cleanup``       none                    none
``LATENCY``     ``range_pattern_on``    none                    ``range_pattern_off``
``WLVL``        ``range_level_coarse``  ``range_level_fine``    ``range_level_off``
``GATE``        ``range_pattern_on``    none                    ``range_pattern_off``
``READ_EYE``    ``range_pattern_on``    none                    ``range_pattern_off``
``WRITE_EYE``   none                    none                    none
==============  ======================  ======================  =================

Standard command table
~~~~~~~~~~~~~~~~~~~~~~

Each range is a ``gly_range_t`` (``start``, ``count``) variable of the
harness.

=====  ======================  ========================================
Entry  Range                   Command
=====  ======================  ========================================
0      ``range_cleanup``       PRE with ``PRE_ALL``
1                              MRW MR25 = 0
2                              MRW MR2 = 0
3      ``range_pattern_on``    MRW MR26 = ``RDPAT.SEED0``
4                              MRW MR27 = ``RDPAT.SEED1``
5                              MRW MR28 = read invert per DQ
6                              MRW MR30 = LFSR select per DQ
7                              MRW MR25 = 1
8      ``range_pattern_off``   MRW MR25 = 0
9      ``range_level_coarse``  MRW MR2 = 0x82
10     ``range_level_fine``    MRW MR2 = 0x02
11     ``range_level_off``     MRW MR2 = 0
12     ``range_osc_start``     MRW MR45 = ``osc_run_code`` (default 8)
13     ``range_osc_read``      MRR MR46 into slot 0
14                             MRR MR47 into slot 1
=====  ======================  ========================================

Entries 15 to 31 are free for tests. ``fw_lane_patterns`` draws nonzero
pattern seeds and per-lane PRBS seeds, sets ``WR_INVERT`` on about a quarter
of the lanes, and draws one LFSR select and one read invert bit per DRAM DQ.
Every lane takes the bits of its DQ (lane modulo ``GROUP_BITS``), because the
DRAM can only set them per DQ.

Channel model
-------------

``gly_chan`` is built with ``new(seed, ranks, groups, group_bits, fine_w)``.
The constructor makes a clean channel (no skew, eyes of 0.5 UI, no jitter,
no drift) with seeded latencies. ``randomize_target(max_lane_skew_ui,
max_group_skew_ui, eye_min_ui, eye_max_ui, jitter_steps)`` then draws a
channel inside the given envelope. The requirement's envelope is
``randomize_target(1.5, 3.0, 0.35, 0.6, 3)``. Every lane skew is clipped so
that its eye and its jitter stay at least two steps inside the code range.
Tests may overwrite single fields afterwards. Arrays are indexed
``[rank][lane]`` or ``[rank][group]``, and all timing fields are in fine
steps.

========================  =========================================  ==================
Field                     Meaning                                    Default
========================  =========================================  ==================
``rd_skew``               read eye centre minus ``CENTRE``           0
``rd_width_max``          read eye width at the best Vref            0.5 UI
``rd_vref_best``          Vref code of the widest read eye           64
``vref_curve``            width lost per code squared off the best   0.04
``rd_width_at``           read eye width of a lane by Vref code      none
``wr_skew``               write eye centre minus ``CENTRE``          0
``wr_width``              write eye width                            0.5 UI
``wr_shift``              write centre step of a group, also seen    0
                          by its oscillator
``dead``                  lane has no eye in either direction        0
``flyby``                 group fly-by skew ``F_g``, 0 to 3 UI       0
``dqs_offset``            fractional DQS offset ``D_g``, below 1 UI  0.5 UI
``latency``               round trip ``L_r`` in beats                seeded, 128 to 326
``jitter``                jitter amplitude, uniform in ``±jitter``   0
``integer_jitter``        data-lane jitter in whole steps            0
``drift_rd``              read centre drift per clock                0
``drift_wr``              write centre drift per clock               0
``drift_start``           clock at which drift starts                0
``drift_base_rd``         read drift held before ``drift_start``     0
``drift_base_wr``         write drift held before ``drift_start``    0
``drift_stop``            clock at which drift stops                 never
``pre_beats``             preamble length in beats                   4
``pre_pattern``           preamble DQS level, bit i at beat i        ``0100``
``glitch``                high pulse before the preamble             0
``glitch_offset``         glitch start in beats before the preamble  3
``glitch_width``          glitch width                               0.5 UI
``seamless_dqs``          no preamble between back-to-back reads     1
``dqs_jitter``            jitter of each DQS sample on its own       0
``fb_delay``              leveling feedback delay in clocks          8
``fb_noise``              noisy band around a feedback transition    2
``fb_stuck``              feedback held at 0 or 1, -1 for none       -1
``osc_base``              oscillator count without drift             2000
``osc_per_step``          count change per step of write drift       4.0
``osc_fault_rank``        rank whose next latched count is replaced  -1 (none)
``osc_fault_group``       group whose count is replaced, -1 for      0
                          every group
``osc_fault_count``       count latched in its place                 0
========================  =========================================  ==================

The read eye width at Vref code ``v`` is
``rd_width_max - vref_curve * (v - rd_vref_best)^2``, not below 0, and 0 for a
dead lane. A lane with an entry in ``rd_width_at[rank][lane]`` for code ``v``
takes that width instead, which gives a lane an eye of any shape over the
Vref codes. The helper functions give the expected values.

========================================  =================================
Function                                  Value
========================================  =================================
``rd_width(rank, lane, vref_code)``       read eye width
``wr_eye_width(rank, lane)``              write eye width, 0 when dead
``true_rd_centre(rank, lane, at_cycle)``  ``CENTRE + rd_skew`` plus drift
``true_wr_centre(rank, lane, at_cycle)``  ``CENTRE + wr_skew + wr_shift``
                                          plus drift
``leveled_wdqs(rank, group)``             ``0.5 UI + flyby``
``gate_code(rank, group, fraction)``      receive-enable code ``fraction``
                                          steps before the preamble's first
                                          rising edge
``gate_pattern(length)``                  ``GATE_PATTERN`` for the preamble,
                                          its 16 toggles and the low DQS
                                          after them
``osc_count(rank, group, at_cycle)``      oscillator count
========================================  =================================

Drift is ``base + rate * (cycle - drift_start)`` after ``drift_start`` and
``base`` before, and it holds its value from ``drift_stop`` on. The oscillator
count moves by ``osc_per_step`` for every step of write drift and of
``wr_shift``. The latencies of the ranks of one channel differ by at most 6
beats.

Slice model
-----------

Read data
~~~~~~~~~

Every RD and MRR that the DRAM answers becomes a burst of 16 beats per lane.
The burst is placed into a ring of 128 clocks of slice data about one clock
before its first beat, using the codes on the block's ports at that time.
Beats that carry no burst hold random bits, taken from a pool of 61 random
bursts that is drawn once per run.

For lane ``l`` of rank ``r`` the model draws a jitter ``j`` and computes
``x = c + j - E`` from the read code ``c`` and the true centre ``E``. With
``k`` the integer nearest to ``x / 2^FINE_W`` the lane is inside eye ``k``
when ``|x - k * 2^FINE_W| < W / 2``, where ``W`` is the eye width at the
group's Vref code. Burst bit ``b`` then appears at core beat
``16t + L_r + b - k``, where ``t`` is the acceptance clock. A lane outside
every eye shows random bits over the burst's nominal beats.

The edge sample of each beat of a lane inside an eye is the earlier bit when
``x < k * 2^FINE_W``, the later bit when ``x > k * 2^FINE_W``, and random on
a tie. For the first beat the earlier bit is whatever the lane showed in the
beat before. Jitter is drawn once per lane and burst from a 32-bit xorshift
generator per lane, uniformly in ``±jitter``, so a sampler near the edge of
an eye passes on some bursts and fails on others. The draw has a resolution
of 1/64 fine step and includes both ends, ``±jitter`` itself. A real lane's
jitter is continuous, and with whole-step draws a lane's votes at a fixed code
would not depend on where its centre lies between two codes. With
``integer_jitter`` set the draw takes whole steps only, which
``track_target_integer_jitter`` uses. Writes draw their jitter from the same
generator by the same rule. Every bound that the tests and the reference model
take from ``jitter`` (the arrival prediction of the latency step, the skew
margin, the reach of the Vref choice, the oscillator read check) depends on
its peak only, so it holds for both kinds of draw. Only how often a code near
an eye edge fails differs, because each end is drawn once in 385 draws rather
than once in 7.

DQS, gate and valid beats
~~~~~~~~~~~~~~~~~~~~~~~~~

Per group the model draws a jitter ``jg`` from the group's own generator,
uniformly in ``±jitter`` and always in whole steps, because the preamble, the
receive-enable code and the DQS sample points are placed on the grid of fine
steps.
The preamble starts at ``(16t + L_r - pre_beats) * 2^FINE_W + D_g + jg`` fine
steps. It carries ``pre_pattern`` for ``pre_beats`` beats, then 16 toggles
starting high, and is low elsewhere. With ``glitch`` set, a high pulse of
``glitch_width`` starts ``glitch_offset`` beats before the preamble. Sample
``rd_dqs[g][b]`` is taken ``re_fine`` steps after core beat ``b``.
With ``dqs_jitter`` set, every sample is also moved on its own, by a draw
within ``±dqs_jitter`` steps (in 1/64 of a step) from a separate generator of
the group. Samples that close to an edge then differ from read to read, and
from bit to bit of one burst.

A DDR5 DRAM drives back-to-back reads without a preamble between them, and
the model does the same by default (``seamless_dqs`` set). Where a later
read's preamble falls on toggles of an earlier burst, the toggles stay. With
``seamless_dqs`` cleared every read shows its own preamble, which then
replaces the last toggles of the earlier burst. A glitch never replaces a
toggle.

The group's burst is marked in ``rd_valid`` (beats ``16t + L_r`` to
``16t + L_r + 15``) and tagged in ``rd_rank`` only when the receive-enable
code, counted from core beat ``16t``, lies inside the preamble. When another
rank's beats are already valid in a group clock, the later burst's beats in
that clock are dropped.

Writes and leveling
~~~~~~~~~~~~~~~~~~~

A WR to a rank that is not in a leveling mode is captured lane by lane. The
lane is inside write eye ``k`` by the read rule, with the write launch code,
``true_wr_centre`` and ``wr_width``. The group's DQS lands
``kd = round((q - leveled_wdqs) / 2^FINE_W)`` UI from its leveled point for
write DQS code ``q``. The DRAM stores sent bit ``b + k + kd`` as bit ``b``.
Bits shifted out of the burst, and every bit of a lane outside its eye, are
random.

A WR to a rank in a leveling mode is a strobe. With
``T = q - leveled_wdqs``, the coarse mode returns 1 for ``|T| < 1 UI`` and
the fine mode returns 1 when ``T mod 2 UI`` is below 1 UI. The value is
random when ``T`` lies less than ``fb_noise`` steps from a transition, a band
of ``2 * fb_noise - 1`` codes. Tests set ``fb_noise`` to at most 3, the
jitter of the target envelope, so the widest noisy band is 5 codes.
``wl_fb`` takes the value in clock ``t + fb_delay`` and holds it until the
next strobe's value arrives.

Timing limits
~~~~~~~~~~~~~

Commands reach the DRAM and slice models one clock after acceptance and read
data returns one clock later. Therefore ``latency`` must be at least 96 beats
and ``fb_delay`` at least 2 clocks. A burst that would land in a clock that
has already been driven is reported as an error.

DRAM model
----------

Each rank has 256 mode registers, 32 banks with an open row each, two 8-bit
pattern generators and a store of written bursts keyed by bank, row and
column. Reads of a location that was never written return random data.
Mode registers that have no function below only store their value.

========  ====================  =================================================
Register  Name                  Function
========  ====================  =================================================
MR2       Leveling              OP[1] leveling mode, OP[7] internal-cycle
                                (coarse) leveling, so 0x82 is coarse, 0x02 fine
MR25      Pattern mode          OP[0] makes every RD return the read pattern
MR26      Pattern seed 0        write restarts LFSR 0 from the value
MR27      Pattern seed 1        write restarts LFSR 1 from the value
MR28      Pattern invert        bit i inverts the pattern on DQ i
MR30      Pattern select        bit i selects LFSR 1 for DQ i
MR31      Pattern read          MRR returns the read pattern
MR45      Oscillator run        write starts the DQS oscillator for 16 * OP
                                clocks (4096 when OP is 0)
MR46      Oscillator count LSB  count bits 7:0, per group
MR47      Oscillator count MSB  count bits 15:8, per group
========  ====================  =================================================

DQ ``i`` of a device is lane ``g * GROUP_BITS + i`` of group ``g``. A pattern
read (MRR to MR31, or RD with MR25 OP[0] set) gives every lane 16 bits of its
LFSR, ``s[7]`` first, inverted where MR28 says, and then steps both
generators of the rank by 16 states. An MRR to any other register returns
the value on the first lane of every group at burst beats 0 to 7, and random
bits elsewhere. At the end of a run the oscillator latches
``osc_count(rank, group, middle of the run)`` for every group. MR46 and MR47
return the last latched count. When ``osc_fault_rank`` names the rank, the
count of ``osc_fault_group`` (of every group when it is -1) is replaced by
``osc_fault_count`` in that one run, ``osc_fault_rank`` returns to -1 and
``osc_fault_cycle`` holds the clock of the latch.

ACT opens a row, PRE closes one bank and PRE with bank 31 and ``col[10]``
set closes all banks of the rank. A WR stores its burst in the row that was
open when the command arrived. In a leveling mode a WR is a strobe and stores
nothing. The DRAM is outside the block's reset, so rows and modes survive a
reset of the block.

The DRAM model checks every command it receives, from the block or from the
controller, against the rules below, in clocks of acceptance. A broken rule is
reported as a testbench error, so it fails any test. The timing figures are
those of the controller model, which meets them by holding ``cmd_ready`` low,
so a report names either a command that the controller should not have
accepted or a row or mode that the block got wrong.

==========================  ===================================================
Command                     Reported when
==========================  ===================================================
ACT                         the bank has an open row, or fewer than
                            ``pre_to_act`` clocks have passed since the bank's
                            last PRE
RD, WR                      the bank is closed, or fewer than ``act_to_rd``
                            clocks have passed since its ACT (a WR in a
                            leveling mode is exempt, because it is a strobe)
RD, MRR                     its burst starts before the previous burst on the
                            bus has ended, plus ``rank_gap`` beats when the
                            rank changes
ACT, RD, MRR                the rank is in a leveling mode, which takes only
                            strobes, mode-register writes and precharges
==========================  ===================================================

A PRE to a closed bank is allowed and restarts ``pre_to_act``. Refresh is
not seen by the DRAM model and is not checked there.

Controller model
----------------

The controller accepts at most one command per clock, either from the block
or of its own, and forwards it to the DRAM one clock later. ``cmd_ready``
depends on the presented command, because the timing rules are met by
holding it low.

======================  ========  ==============================================
Field                   Default   Meaning
======================  ========  ==============================================
``ready_pct``           100       chance per clock that ready is offered
``refresh_en``          0         periodic refresh
``refresh_period``      1404      clocks from one refresh to the next
``refresh_length``      106       clocks of a refresh with ready low
``act_to_rd``           6         clocks from ACT to RD or WR of the bank
``pre_to_act``          6         clocks from PRE to ACT of the bank
``rank_gap``            4         beats between read bursts of two ranks
``grant_delay_min``     0         least clocks from request to drain
``grant_delay_max``     0         most clocks from request to drain
``grant_period``        0         least clocks between grants, 0 for none
``grant_lead``          0         clocks by which a periodic drain starts early
``grant_grid``          0         grid of grant slots in clocks, 0 for none
``grant_origin``        0         clock of one slot of the grid
``grant_late``          0         clocks added to the next slot only
``early_close_pct``     0         chance that a window is cut short
``ack_drop``            0         cut the next window short, then clear
``withhold_grant``      0         never acknowledge
``stall_ready_after``   -1        ready low for good after this many commands
``drain_tail``          4         clocks after the last read burst before ack
``traffic_en``          0         normal traffic of the controller's own
``traffic_pct``         25        chance per clock of an own command
``own_bank``            30        bank used by own traffic
``own_bursts``          4         reads and writes per own row
``own_read_pct``        50        per rank, chance that an own access is a read
======================  ========  ==============================================

A read's data burst must not overlap the previous one on the bus, and a rank
switch adds ``rank_gap`` beats. An ACT waits while the controller's own row
is open in that bank, and the controller then precharges it. Refresh is
postponed while a row that the block opened is open.

When ``phyupd_req`` rises, the grant delay is drawn and, with
``grant_period``, stretched to that distance from the last grant, less
``grant_lead``. The controller keeps accepting commands until the delay has
passed. It then drains, which means it accepts no command from the block and
issues none of its own. When every read burst has ended and ``drain_tail``
clocks have passed, ``phyupd_ack`` rises and stays until the request falls. A
lead that covers the drain keeps periodic windows at most ``grant_period``
clocks apart. With ``grant_grid``, a request waits for the first slot
(``grant_origin`` plus a multiple of ``grant_grid``) after the previous
grant, the drain starts ``grant_lead`` clocks ahead of it, and ``phyupd_ack``
rises in the slot's clock, or later when the drain takes longer. The
tracking tests use this to grant on a fixed 8,000-clock grid. A window
that is cut short drops the ack after 1 to 4 cycles with the request still
high. A request that falls before the ack is a withdrawal and the grant is
abandoned.

With ``traffic_en`` set, the controller issues its own ACT, RD, WR and PRE to
``own_bank`` of every rank in turn, outside drains and refreshes. On a rank
whose DRAM is in a pattern or leveling mode it only closes its own row,
because its reads would advance the pattern generators and its writes would be
strobes.

The model keeps counters in ``ctrl``.

====================  ==================================
Counter               Meaning
====================  ==================================
``injected``          commands accepted from the block
``own_commands``      commands of the controller's own
``grants``            windows acknowledged
``early_drops``       windows cut short
``withdrawals``       requests withdrawn before the ack
``refreshes``         refreshes started
``last_grant_cycle``  first clock of the last ack
``last_grant_type``   ``phyupd_type`` of the last window
====================  ==================================

Smoke test
----------

The smoke test trains the read eye of rank 0 on a gentle channel
(``randomize_target(0.25, 0.5, 0.5, 0.6, 1)``, best Vref 64) with refresh,
80 % ready and grant delays of 2 to 16 clocks. The latency register is
written with the channel's latency, and the program is a clean-up table step
followed by a read-eye step at one Vref point with 3 passes of 4 reads.

The test passes when the program ends with ``PROG_DONE``, both steps report
``OK``, and every lane is centred within 2 fine steps of
``true_rd_centre``, with its active read code equal to its reported centre.

Sequencer unit testbench
------------------------

The sequencer unit testbench (``dv/unit/seq``, ``make unit-seq``) places
``gly_seq`` alone between behavioural models of the units around it and
drives its configuration interface directly. Each case starts from a reset.
The models answer through the internal interfaces that the design description
lists, with the timing below.

======================  ==========================================================
Model                   Behaviour
======================  ==========================================================
command unit            Takes a job when idle and issues one command per clock,
                        with ``done`` on the last. A table job issues its range,
                        and its ``RD`` and ``MRR`` entries count as reads. A
                        strobe or gate-read job issues ``count`` commands, and
                        other jobs issue the case's number of reads. ``stop``
                        ends a job within two more commands. A case can refuse
                        every job.
compare unit            Compares a read 12 clocks after its acceptance clock.
                        ``idle`` trails a new read by one clock, as in
                        ``gly_cmp``, or by two, the most that the sequencer
                        allows.
update unit             Keeps shadow and active read codes. A training window
                        ends with ``done`` 5 clocks after the request and
                        applies every shadow code, except the windows that a
                        case cuts short, which apply nothing. While tracking it
                        opens a window of its own every 40 clocks. ``dirty_any``
                        is set by every shadow write and by each answer of an
                        engine. A case can leave the requests unanswered.
step engines            One model for the eye and one for the leveling engine.
                        Per step type a plan of position jobs and a final
                        status, an answer 3 clocks after ``pos_req``, busy for
                        4 clocks after each compared read, ``done`` 5 clocks
                        after ``abort``. A case can leave the requests
                        unanswered.
latency evaluation      ``done`` 6 clocks after ``finish``, with the case's
                        result and number of arrived lanes, or never.
tracking unit           Busy for 30 clocks after a baseline request and for
                        25 clocks after ``track`` falls. Settle runs rounds of
                        40 busy clocks, each followed by a shadow write that
                        must be applied before the next round, and ends after
                        the case's number of rounds, or never.
======================  ==========================================================

The leveling plan is four coarse strobe positions, the mid range and three
fine strobe positions. The gate plan is four gate-read positions and each eye
plan three positions. The models check the handshakes they see, and the
testbench derives the expected jobs, step ends and codes from the program and
the model settings. The cases and checks are listed in the test plan under
"Sequencer unit testbench".

Deliberate faults of the order checker
--------------------------------------

The faults below are deliberate test bugs. Each was applied to a copy of the
tree outside the repository, never to the product, and the named test was
run on that copy. The message is the first one that
``gly_chk_order`` printed.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Fault in the copy
     - Test and build
     - First message of the order checker
   * - The eye engine's choice of the next Vref point negated
       (``!(point <= nominal_point)`` in gly_eye), the fault of mutant row 13
     - ``corner_four_groups``, built as in the test target
     - ``rank 0 entry 4 (step 5) moved from Vref point 8 (code 64) to Vref
       67, walk expects point 7 (code 61)`` at clock 51,620. The test itself
       fails only when the read-eye step times out, near clock 1,075,000.
   * - ``phyupd_type`` 0 turned into 2 at the top (an internal net between
       the update unit and the port, and one assign in gly_top), so that every
       training window is requested as a firmware window
     - ``gate_phase``, training-only build (``TB_OPTIONS`` of
       ``+define+GLY_TRAINING_ONLY``)
     - ``firmware window requested without CTRL.APPLY`` at clock 1,974. The
       test fails with 264 checker failures, one for each of its 264
       windows, and its own checks pass.

Each copy was built and run with the plusargs of the test target. A rerun
needs a build of its own, so it has no make target. When the window type
fault was run, the ``smoke`` test did not yet count bound checker failures,
so it passed on that copy although the order checker printed that message up
to its limit of 40. It counts them now, and on the netlist it counts those
of the two checkers bound there.
