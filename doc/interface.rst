Gully-PHY interface specification
=================================

Gully-PHY trains and tracks the timing codes of a two-rank, 80-bit DDR5 RDIMM
PHY. It runs on one clock (``clk``, 360 MHz) with one synchronous active-low
reset (``rst_n``). Every clock carries 16 beats (unit intervals, UI) of every
DQ lane. Firmware programs the block over APB4, the block injects its own DRAM
commands into the controller, compares what comes back, and moves the codes
that drive the analog slices only inside update windows that the controller
grants.

This document specifies everything that is seen at the ports and registers.
The internal partition is described in the design description.

Build parameters
----------------

================  =======  ============  ==========================================
Parameter         Default  Tested range  Meaning
================  =======  ============  ==========================================
``RANKS``         2        1 to 4        ranks trained and tracked
``GROUPS``        20       4 to 20       DQS groups
``GROUP_BITS``    4        4 or 8        DQ lanes per group
``FINE_W``        6        4 to 7        fine code bits (4 only in the proof build)
``LEDGER_DEPTH``  32       4 or 32       outstanding reads
================  =======  ============  ==========================================

``LANES = GROUPS * GROUP_BITS``. Lane ``l`` belongs to group
``l / GROUP_BITS``. Fixed sizes: ``COARSE_W = 2``, ``RE_COARSE_W = 10``,
``VREF_W = 7``, 32 command-table entries, 8 program entries, 16 Vref points.

Codes
-----

A code is one unsigned number with the coarse UI count above the fine field.
One fine step is ``2^-FINE_W`` UI and a carry from fine into coarse is an
ordinary add. The coarse and fine output ports of a code are two slices of one
register and always change in the same cycle.

==============  ========================  ================  ===========
Kind            Width                     Range             Reset value
==============  ========================  ================  ===========
read sampling   ``COARSE_W + FINE_W``     0 to 4 UI - 1     2.0 UI
write launch    ``COARSE_W + FINE_W``     0 to 4 UI - 1     2.0 UI
receive enable  ``RE_COARSE_W + FINE_W``  0 to 1024 UI - 1  0
write DQS       ``COARSE_W + FINE_W``     0 to 4 UI - 1     2.0 UI
Vref            ``VREF_W``                0 to 127          64
==============  ========================  ================  ===========

``CODE_MAX`` is ``2^(COARSE_W + FINE_W) - 1`` and ``CENTRE`` is
``2^(FINE_W + 1)`` (2.0 UI).

Ports
-----

Clock, reset and firmware
~~~~~~~~~~~~~~~~~~~~~~~~~

===========  ===  =====  ====================================================
Port         Dir  Width  Description
===========  ===  =====  ====================================================
``clk``      in   1      the only clock, rising edge
``rst_n``    in   1      synchronous reset, active low
``psel``     in   1      APB4 select
``penable``  in   1      APB4 enable
``pwrite``   in   1      APB4 write
``paddr``    in   16     byte address, bits 1:0 ignored
``pwdata``   in   32     write data
``pstrb``    in   4      byte strobes
``pprot``    in   3      ignored
``prdata``   out  32     read data, valid with ``pready`` in the access phase
``pready``   out  1      access complete
``pslverr``  out  1      access refused, valid with ``pready``
``irq``      out  1      level, OR of enabled interrupt status bits
===========  ===  =====  ====================================================

Command injection
~~~~~~~~~~~~~~~~~

===============  ===  ==========  ======================================================
Port             Dir  Width       Description
===============  ===  ==========  ======================================================
``cmd_valid``    out  1           a command is presented
``cmd_ready``    in   1           the controller accepts it in this cycle
``cmd_type``     out  3           0 ACT, 1 RD, 2 WR, 3 PRE, 4 MRW, 5 MRR
``cmd_rank``     out  2           target rank
``cmd_bank``     out  5           bank (bank group and bank), ACT, RD, WR, PRE
``cmd_row``      out  18          row, ACT
``cmd_col``      out  11          column, RD and WR
``cmd_mr_addr``  out  8           mode register, MRW and MRR
``cmd_mr_data``  out  8           mode register data, MRW
``cmd_wdata``    out  LANES x 16  write data of a WR, bit ``[l][b]`` is beat b of lane l
===============  ===  ==========  ======================================================

A PRE with ``cmd_bank`` equal to 31 and ``cmd_col[10]`` set closes all banks of
the rank. In every PRE of the block the other bits of ``cmd_col`` are 0, and
bit 10 is set only for a precharge of all banks.
The port follows the usual ready/valid rule. A command is accepted
in a cycle in which ``cmd_valid`` and ``cmd_ready`` are both 1, and that cycle
is its acceptance clock. Once presented, a command and all its fields stay
unchanged until accepted. It is never withdrawn, even by abort, timeout or a
window request. At most one command is accepted per cycle and commands are
accepted in program order. ``cmd_wdata`` is meaningful only with a WR.

The controller enforces every DRAM timing rule by holding ``cmd_ready`` low,
forwards accepted commands in order at a fixed delay, postpones refresh while
a row that the block opened is open, and stops accepting injected commands
only when it starts to drain for an update acknowledge.

Slice inputs
~~~~~~~~~~~~

============  ===  ===========  ====================================================
Port          Dir  Width        Description
============  ===  ===========  ====================================================
``rd_dq``     in   LANES x 16   data samples, ``[l][b]`` is core beat b of the clock
``rd_edge``   in   LANES x 16   edge samples, half a UI before each data sample
``rd_dqs``    in   GROUPS x 16  DQS samples at the receive-enable fine phase
``rd_valid``  in   GROUPS x 16  beat belongs to a gated read burst
``rd_rank``   in   GROUPS x 2   rank of the valid beats of the group in this clock
``wl_fb``     in   GROUPS       write-leveling feedback
============  ===  ===========  ====================================================

Update handshake and codes
~~~~~~~~~~~~~~~~~~~~~~~~~~

===============  ===  =======================  ==================================
Port             Dir  Width                    Description
===============  ===  =======================  ==================================
``phyupd_req``   out  1                        update window request
``phyupd_type``  out  2                        0 training, 1 tracking, 2 firmware
``phyupd_ack``   in   1                        window granted
``rd_coarse``    out  RANKS x LANES x 2        read sampling, UI count
``rd_fine``      out  RANKS x LANES x FINE_W   read sampling, fine code
``wr_coarse``    out  RANKS x LANES x 2        write launch, UI count
``wr_fine``      out  RANKS x LANES x FINE_W   write launch, fine code
``re_coarse``    out  RANKS x GROUPS x 10      receive enable, UI count
``re_fine``      out  RANKS x GROUPS x FINE_W  receive enable, fine code
``wdqs_coarse``  out  RANKS x GROUPS x 2       write DQS, UI count
``wdqs_fine``    out  RANKS x GROUPS x FINE_W  write DQS, fine code
``vref``         out  RANKS x GROUPS x 7       host receiver Vref
===============  ===  =======================  ==================================

Slice timing model
------------------

The block, the channel model and the DRAM model use the following
definitions. Clock ``t`` carries core beats ``16t`` to ``16t + 15``, and bit
``b`` of a 16-bit slice port in cycle ``t`` is core beat ``16t + b``.

Read data
~~~~~~~~~

A read of rank ``r`` is any RD, or an MRR, accepted at clock ``t``. Its burst
beat ``b`` (0 to 15) is presented by a lane that samples inside its eye at core
beat ``16t + L_r + b``, where ``L_r`` is the round-trip latency of rank ``r`` in
beats, a property of the channel.

The eye of lane ``l`` of rank ``r`` is centred at read code
``E = CENTRE + S_l`` (in fine steps), where ``S_l`` is the lane's skew, and has a
width ``W`` that depends on the group's Vref code. With read code ``c`` and
jitter ``j``, the lane captures burst bit ``b + k`` at the core beat where bit
``b`` is due, provided that ``|c + j - E - k * 2^FINE_W| < W / 2`` for some
integer ``k``. A code one UI later therefore shows every bit one beat earlier.
Outside every eye the lane shows arbitrary bits. The latency step measures
``L_r``, or a beat below or above it when every lane's eye lies in one half of
the code range, and the read codes then sit one UI above or below the
``k = 0`` centres, which samples at the same instant. At the measured latency
each lane passes in exactly one eye of its code range.

Data that arrives when no read of the block is due is ignored. Valid beats,
rank tags and DQS samples do not take part in the compare.

Read patterns
~~~~~~~~~~~~~

In the latency, gate and read-eye steps the DRAM's read training pattern
supplies the data. The pattern is built from two 8-bit LFSRs with the
polynomial ``x^8 + x^6 + x^5 + x^4 + 1``. Each LFSR state ``s`` gives one bit
per UI, ``s[7]``, and then steps to ``{s[6:0], s[7] ^ s[5] ^ s[4] ^ s[3]}``.
A lane carries LFSR 0 or LFSR 1 (its ``RD_LFSR_SEL`` bit), optionally inverted
(its ``RD_INVERT`` bit). Both LFSRs of a rank restart from the seeds
``RDPAT.SEED0`` and ``RDPAT.SEED1`` at the first pattern read of each step and
advance 16 states for every pattern read of that rank, whatever the result of
its compare. Firmware writes the same seeds, lane assignment and inversion into
the DRAM through the command table on entry to each read step, which restarts
the DRAM's generators. A pattern read is an MRR to ``TRAFFIC.PAT_MRA``
(31 by default), or an RD between ACT and PRE when ``TRAFFIC.PAT_RD`` is set.

Write data
~~~~~~~~~~

Write data is per-lane PRBS15 with the polynomial ``x^15 + x^14 + 1``. A lane's
state ``s`` gives bit ``s[14]`` per UI and steps to ``{s[13:0], s[14] ^ s[13]}``.
Each lane starts from its ``PRBS_SEED`` at the first WR of every write-eye pass
and advances 16 states per WR. Its bits are inverted where the lane's
``WR_INVERT`` is set, which gives crosstalk patterns with neighbours. The reads
of a pass expect the same sequence, from the seed again.

Writes
~~~~~~

The controller launches the write data of a WR at the write latency. The
DRAM samples lane ``l`` with its group's DQS. The write launch code of a lane
is relative to its group's write DQS, and the lane's write eye is centred at
``CENTRE + SW_l`` with width ``WW``. The write DQS code of group ``g`` is
leveled at ``0.5 UI + F_g``, where ``F_g`` (0 to 3 UI) is the group's fly-by
skew. A DQS that lands ``k`` UI (rounded) from the leveled point shifts every
captured bit of the group by ``k`` beats.

Write leveling feedback
~~~~~~~~~~~~~~~~~~~~~~~

A leveling strobe is a WR accepted while the DRAM is in a leveling mode. Let
``T = q - (0.5 UI + F_g)`` be the strobe's arrival, for write DQS code ``q``,
relative to the CK rising edge that the write latency names. ``wl_fb[g]`` is
sampled ``LVL_CFG.FB_DELAY`` clocks after the strobe's acceptance clock. In the
DRAM's coarse (internal-cycle) mode it is 1 when ``|T| < 1 UI``. In its fine
(external) mode it is the CK level at ``T``, high for ``T mod 2 UI`` in
``[0, 1 UI)`` and low otherwise, so rising edges lie at ``T = 0`` and
``T = +-2 UI``. Both modes are noisy within a few fine steps of a transition.
The leveled write DQS code is the one at ``T = 0``.

Receive enable and DQS samples
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The receive-enable code of a group counts UI from core beat 0 of a read's
acceptance clock. ``rd_dqs[g][b]`` is the received DQS of group ``g`` at time
``16t + b + re_fine / 2^FINE_W`` UI. For a read accepted at clock ``t`` the DQS
of group ``g`` shows the programmed preamble starting at beat
``16t + L_r - GATE_CFG.PRE_BEATS + D_g`` (with ``D_g``, the group's fractional
DQS offset, in ``[0, 1)`` UI), then one toggle per UI for 16 beats, and low
before and after. A glitch may appear before the preamble. The trained gate
sits ``GATE_CFG.FRACTION`` fine steps before the rising edge of the preamble.
A gate that is not inside the true preamble makes the slice drop that group's
burst from ``rd_valid``.

Valid beats and edge samples
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``rd_valid[g][b]`` marks beats that belong to a gated read burst of rank
``rd_rank[g]``, whether the read came from normal traffic or from the block.
Only one rank's beats are valid in a group in one clock. ``rd_edge[l][b]`` is
taken half a UI before ``rd_dq[l][b]``. On a valid transition
(``rd_dq`` of beat ``b - 1`` differs from beat ``b``, both valid), an edge
sample equal to the earlier bit means the sampler is early and the code must
rise, and an edge sample equal to the later bit means it is late and the code
must fall. Beat ``b - 1`` of beat 0 is beat 15 of the previous clock.

Mode-register reads
~~~~~~~~~~~~~~~~~~~

An MRR that is not a pattern read returns, for each group ``g``, the register
value on the group's first lane (``l = g * GROUP_BITS``): bit ``i`` of the value
at burst beat ``i``, for ``i`` from 0 to 7. The other beats are ignored. The
block captures the value into ``MRR_VALUE`` of the rank, in the byte that the
table entry's ``MRR_SLOT`` names.

Update window
-------------

The block raises ``phyupd_req`` when it has codes to apply. The controller
drains its own traffic and every outstanding read, stops accepting injected
commands, and raises ``phyupd_ack``. While both are 1 the block copies codes
from its shadow array to the active array, one (rank, group) per cycle, then
drops ``phyupd_req``. The controller then drops ``phyupd_ack``. A (rank, group)
is taken in a cycle in which both are 1 and written two cycles later if
``phyupd_ack`` is still 1 then, so the first code changes after the third such
cycle. The pairs taken in the two cycles before an acknowledge drop are not
applied and count as taken.

Rules seen at the ports:

* A code output changes at a rising edge only if ``phyupd_req`` and
  ``phyupd_ack`` were both 1 in the cycle before that edge. Reset is the only
  exception.
* ``phyupd_ack`` gates the write enable of the active array directly. If the
  controller drops ``phyupd_ack`` while ``phyupd_req`` is still 1, nothing more
  is applied from that cycle on, the block drops ``phyupd_req`` in the next
  cycle, sets ``IRQ_STATUS.ACK_DROP``, and requests a new window for what is
  left.
* A window lasts at most ``WINDOW.WIN_LEN`` application cycles. What is left
  waits for the next window.
* A window that has applied fewer than ``WIN_LEN`` (rank, group) pairs ends
  only when every pair that it has not applied matches its shadow, counting
  every shadow write that the update engine accepted two or more cycles before
  ``phyupd_req`` falls. A pair that it has applied waits for the next window,
  also when a later shadow write makes it pending again. An acknowledge drop
  or a withdrawal ends a window early.
* The block may drop ``phyupd_req`` before ``phyupd_ack`` rises (withdrawal).
  Abort, timeout and a stop of tracking use this, also for a request raised
  by ``CTRL.APPLY``. An ack that rises in the cycle the request falls applies
  nothing.
* After ``phyupd_req`` falls it is not raised again until ``phyupd_ack`` has
  been 0 for one cycle.
* No injected command is accepted while ``phyupd_ack`` is 1. A command that the
  block presented before the request stays presented through the window.
* While ``phyupd_req`` is 1 with ``phyupd_type`` 0 or 2, the block presents
  no new command, also when a firmware request of ``CTRL.APPLY`` meets a
  program or tracking. A new command is one presented after a cycle with
  ``cmd_valid`` at 0 or after an acceptance. The commands held back follow
  after the request has fallen. While a tracking window (type 1) is requested
  the block may present new commands. A request that is never granted holds
  the commands of a step until its timeout, whose cleanup withdraws the
  request, and those of tracking until ``CTRL.TRK_EN`` is cleared, whose stop
  withdraws it.
* In training, all reads of the block have retired before it raises the
  request.
* Each (rank, group) is applied at most once per window. A code whose shadow
  value is a tracking target moves at most two fine steps toward it in a
  window, whatever the window's ``phyupd_type``.

Every shadow code carries a limit flag, set to 1 by a shadow write of a
tracking pass and to 0 by every other shadow write (training steps, settle,
hand-off and the code window). A code is applied with the two-step limit when
its flag is 1 as the next values of its (rank, group) are computed. A later
write to the same code replaces the flag with its own, and a write to other
codes of the pair leaves it unchanged.

Groups are applied in order of their error class, the largest first. The
class of a (rank, group) is set by the largest distance ``d`` between a shadow
code and its active code over the group's codes:

=====  ===========
Class  ``d``
=====  ===========
0      0
1      1
2      2
3      3 to 4
4      5 to 8
5      9 to 16
6      17 to 32
7      above 32
=====  ===========

Groups of equal class are taken in turn. Each (rank, group) has the slot
number ``s = rank * GROUPS + group``. Of the groups in the largest class, the
one with the lowest slot at or above a pointer is taken, or the lowest slot
when none lies at or above it. Taking slot ``s`` moves the pointer to
``s + 1``, also when an acknowledge drop stops its application. The pointer is
0 after reset and is kept from one window to the next. When ``D`` groups stay
pending in the largest class, each of them is therefore applied within
``ceil(D / WIN_LEN)`` windows (a ``WIN_LEN`` of 0 counts as 1), counting the
windows that are not cut short by an acknowledge drop or a withdrawal. Groups
of a smaller class wait while a larger class is pending.

Operation
---------

Firmware loads the command table, the step program and the step parameters,
sets ``CTRL.RANK_EN``, and writes ``CTRL.START``. The block runs the program
once for each enabled rank, from the lowest, then the settle step for all
enabled ranks when ``CTRL.SETTLE_EN`` is set, then tracks when
``CTRL.TRK_EN`` is set. ``STATUS.BUSY`` is 1 from the start until the last
step (or its cleanup) has ended. ``IRQ_STATUS.PROG_DONE`` is set at the end.
While tracking, ``STATUS.BUSY`` is 0 and ``STATUS.TRACKING`` is 1. Clearing
``CTRL.TRK_EN`` stops tracking at a safe point: ``STATUS.TRACKING`` stays 1
until the tracking loops have finished their work in progress and no window
is open. Setting it again restarts tracking through the settle
step, as "Stopping and restart" describes.

Step program
~~~~~~~~~~~~

Each program entry names a step type and three command-table ranges (entry,
mid and exit, each a start index and a count, count 0 meaning none). A range
wraps from entry 31 to entry 0. The program ends at the first ``END`` entry or
after entry 7.

A ``TABLE`` step runs its entry, mid and exit ranges in that order. Every
other step runs its entry range before its body and its exit range after it.
The mid range is run by the leveling step between the coarse and fine search.
Firmware starts every program with a table step that precharges all banks and
takes the DRAM out of every training mode, because a reset of the block can
leave a row open or a mode set.

Each step ends with status ``OK``, ``ITEM_FAIL`` (some lanes or groups failed
and are reported, the program goes on), ``STEP_FAIL`` (the step could not
produce a result; the remaining steps of that rank are skipped and the next
rank starts), ``TIMEOUT`` or ``ABORTED`` (the program stops). The status is
kept in ``STEP_STATUS`` per rank and program entry.

Command table
~~~~~~~~~~~~~

Each entry is one command (``ACT``, ``RD``, ``WR``, ``PRE``, ``MRW``, ``MRR``)
or ``WAIT``, sent to the rank that the program is running. After an entry's
command is accepted (or at once for ``WAIT``) the block waits ``WAIT`` clocks
before it presents the next. A ``WAIT`` entry may add one clock of its own.
``PRE_ALL`` turns a PRE into a precharge of all
banks. An ``RD`` from the table is not compared. An ``MRR`` is captured into
``MRR_VALUE``. A ``WR`` carries zero data.
The ``COL`` field of a PRE entry is not used.

Training traffic
~~~~~~~~~~~~~~~~

Each sweep position runs ``P`` passes (``TRAFFIC.PASSES``) of ``N`` reads
(``TRAFFIC.N``). With the default ``PAT_RD = 0`` a read pass is ``N`` MRRs to
``PAT_MRA``. With ``PAT_RD = 1`` it is ACT, ``N`` RDs, PRE. A write pass is
ACT, ``N`` WRs, ``N`` RDs of the same columns, PRE. ACT and PRE use
``TRAIN_ROW.BANK`` and ``TRAIN_ROW.ROW``. Burst ``i`` of a pass uses column
``TRAIN_COL + 16 i``. Every read is compared over its 16 beats with the expected
pattern. A lane's error count for a pass is the number of wrong bits over the
pass. A lane passes a pass when that count is at most ``WINDOW.ERR_THRESH``,
and passes a position when it passes more than half of the ``P`` passes.

Per position the block writes the position's codes into the shadow array, has
them applied in a window (as many windows as it takes, so that no code of the
step is still pending when traffic starts), runs the passes, waits until every
read has been compared, and then decides the next position. Every code change
of a step, including Vref, is applied in a window. A step ends with its final
codes applied.

Latency step
~~~~~~~~~~~~

The DRAM must be set to return the read pattern by the step's entry range. For
each phase ``p`` from 0 to 7 the rank's read codes are all set to
``CENTRE + p * 2^(FINE_W-3)`` and applied in a window. Then, for each candidate
``c`` from ``LAT_RANGE.LO`` to ``LAT_RANGE.HI`` (at most 32 candidates), two
pattern reads are issued, each compared at candidate ``c``: its burst is
expected at core beat ``16t + c``. A lane matches a read when all 16 bits are
right. A lane arrives at the first (phase, candidate), in the order of the
sweep, at which it matches both reads of one candidate.

For an alignment ``L``, the estimated centre of an arrived lane is
``code(p) + (c - L) * 2^FINE_W``. The block picks the ``L`` in
``[LO, HI]`` that puts the most arrived lanes' estimated centres inside
``[0, CODE_MAX]``, then, among those, the one whose smallest margin
``min(e, CODE_MAX - e)`` over the lanes inside is largest, then the smallest
``L``. If fewer than half of the lanes arrived the step ends with
``STEP_FAIL`` and ``LATENCY`` of the rank is unchanged. Otherwise the step ends
with ``OK`` and ``LATENCY`` of the rank is set to ``L``. The read codes are
then restored to their values at the step's start.

Read-eye step
~~~~~~~~~~~~~

Firmware names the Vref points (``VREF_LIST``, ``VREF_CFG.COUNT`` points) and
the nominal point (``VREF_CFG.NOMINAL``). At the nominal point the rank's Vref
codes take the nominal value and every read code of the rank is swept together
from 0 to ``CODE_MAX`` in steps of one. For each lane the block keeps the
widest run of consecutive passing positions (the first one found on a tie).
Its left and right edges are the first and last passing codes of the run, its
width is ``right - left + 1`` and its centre is ``(left + right + 1) >> 1``.
A lane with a passing position at the nominal point is live from the start.

The other points are then visited walking outward from the nominal point:
``n - 1`` down to 0, then ``n + 1`` up to ``COUNT - 1``. The nominal point has
walk index 0 and the ``k``-th point visited after it has walk index ``k``. At
each point every lane either walks from a start code or scans, one code per
position, and the point ends after the position at which every lane has
finished.

A walking lane tests its start code, then steps down one code per position
until it fails (or reaches 0), then steps up from the start until it fails (or
reaches ``CODE_MAX``). A lane that fails its start code is closed at that
point.

A lane without a start code scans the codes ``k * S + S / 2`` for ``k`` = 0,
1, 2 and so on, where the stride ``S`` is a quarter UI (``2^(FINE_W-2)``
codes). At its first passing code it walks out from that code, first down from
the code below it and then up from the code above it. A lane whose scan passes
no code is closed at that point, after 16 positions. The stride is chosen
below the narrowest eye of the requirements (0.35 UI), so the scan cannot step
over a passing run of a quarter UI or more. At ``FINE_W`` = 6 with 3 fine
steps of jitter either way, a 0.35 UI eye still passes at least 16
consecutive codes.

A lane's edges at a point are those of the passing run that holds its start
code or its first passing scan code, and a lane closed at a point has width 0
there. A lane that has finished holds its start code (after a scan, its first
passing code or its last scan code) until the point ends.

Start codes are kept per side of the nominal point. After the nominal point a
live lane takes its nominal centre as its start code, and the other lanes have
none. After every later point, a live lane that is open there takes its centre
at that point, and every other lane keeps what it had. When the walk turns to
``n + 1``, only the lanes that were live at the nominal point start from their
nominal centre again, and every other lane scans.

A lane that is not live joins its group, and is live from then on, at the
first point at which it is open and every live lane of its group is open too.
Several lanes can join at one point, and in a group without a live lane every
lane that is open at a point joins there. A lane that has not joined by the
last point is marked failed. It is never centred and keeps its code from the
step's start.

Each eye-map word holds, for one (rank, group, point), the number of live
lanes of the group at the end of the step and the narrowest width among them
at that point, where a lane closed at that point counts as width 0. A point's
words are written when the point ends. The words of a group's points whose
walk index is lower than that of the group's last join counted too few lanes,
and they are written again after the last point, with width 0 and the final
number of live lanes. At each such point the joining lane or a lane already
live was closed, so the narrowest width there is 0. Until the step has ended a
read can return the first word of such a point.

Per group the chosen point has the widest narrowest eye. A tie goes to the
point nearer the nominal point, then to the lower index. Every live lane of
the group is open at the chosen point. The group's Vref code takes the chosen
point's value and its live lanes take their centres at that point. A group
with no live lane keeps its codes and Vref and is set in ``GROUP_FAIL``.

Results (left, right, centre and status) are written per lane at the end of
the step. The step ends with ``ITEM_FAIL`` when a lane has failed, otherwise
with ``OK``.

Write-eye step
~~~~~~~~~~~~~~

As the read eye at the nominal point alone, with the write launch codes swept
and write passes as traffic. Results go to the write half of the results
memory. The Vref codes keep the values that the read eye chose.

Write-leveling step
~~~~~~~~~~~~~~~~~~~

The leveling step sets the write DQS code of every group of the rank to the
arrival ``T = 0``, the CK rising edge that the write latency names. The entry
range must put the DRAM into its coarse (internal-cycle) leveling mode and the
mid range must switch it to its fine (external) mode. The step runs these
positions in order:

======  ====================  ==========================  ===================
Phase   Positions             Write DQS code of group g   Traffic
======  ====================  ==========================  ===================
coarse  4, for k = 0 to 3     ``k * 2^FINE_W``            ``STROBES`` strobes
mid     1                     unchanged                   the mid range
fine    at most               one step up its window per  ``STROBES`` strobes
        ``2^(FINE_W+1) + 1``  position
======  ====================  ==========================  ===================

A strobe is a WR to bank ``TRAIN_ROW.BANK`` and column ``TRAIN_COL`` without ACT
or PRE, and it gives one sample of ``wl_fb`` per group. A group votes 1 at a
position when more than half of its ``LVL_CFG.STROBES`` samples are 1. A
count of 0 strobes makes every vote 0.

After the coarse positions each group takes its longest run of consecutive
positions that voted 1, the one with the lower ``k`` on a tie. For a run from
``k1`` to ``k2`` the coarse centre is ``c0 = (k1 + k2) * 2^(FINE_W-1)``. A group
with no vote of 1 fails. When every group has failed, the step ends without the
mid range and the fine search.

In the fine search each group that passed sweeps its own window from
``max(c0 - 2^FINE_W, 0)`` to ``min(c0 + 2^FINE_W, CODE_MAX)``, one fine step
per position, all groups in parallel. A group that has reached the top of its
window stays there and takes no further votes. A failed group stays at its
code from the step's start. The search ends after the position at which every
group has reached the top of its window.

The rising edge is then found in each group's votes, taken in sweep order.
With ``S`` equal to ``LVL_CFG.STABLE`` (0 acts as 1), the vote at code ``x``
is a counted edge when all of the following hold:

* the vote at ``x`` is 1,
* the ``S`` votes of the sweep before it are 0,
* counting from ``x``, a run of ``S`` consecutive votes of 1 is complete before
  a run of ``S`` consecutive votes of 0.

Votes that flip between the two stable runs do not stop the edge from
counting, and its code is the first 1 after the stable 0 run. A falling CK
edge never counts because no stable 0 run precedes it, provided that ``S`` is
at least the noise width ``w``. The feedback is unreliable at codes less than
``w`` fine steps from a CK transition, so a falling edge has ``2w - 1`` noisy
votes around it, and with ``S`` below ``w`` a stable 0 run and a stable 1 run
can both fit among them. ``S`` must also leave ``S`` stable votes on either
side of the rising edge inside the window, which holds up to
``2^(FINE_W-1) - w``. Of the counted edges
the one nearest ``c0`` wins, the lower code on a tie. The window holds the
edge at ``T = 0`` and neither rising edge at ``T = +-2 UI``, so a group with a
fly-by skew above 2 UI still levels to the right edge.

===============  =====================================  =============================
Group            Write DQS code at the end of the step  Report
===============  =====================================  =============================
edge found       the winning edge code                  none
no counted edge  its code at the step's start           ``GROUP_FAIL``, ``FAIL_INFO``
===============  =====================================  =============================

The step ends with ``ITEM_FAIL`` when a group failed, otherwise with ``OK``.

Gate step
~~~~~~~~~

The gate step places the receive-enable code of every group of the rank
``GATE_CFG.FRACTION`` fine steps before the rising edge of the DQS preamble.
The entry range must set the DRAM to return the read pattern. Each position
issues ``GATE_CFG.READS`` gate reads, which are pattern reads as in the latency
step. For a gate read accepted at clock ``t`` the block keeps, per group, a
window of 32 DQS samples, where bit ``b`` is ``rd_dqs`` at core beat
``16t + B + b`` and ``B = LATENCY[rank] - GATE_CFG.PRE_BEATS - 1`` (0 when
the latency is not larger). The window starts one beat before the preamble's
first beat, because the latency step may report ``LATENCY`` one beat above
the round trip (when every lane's read eye lies in the upper half of the code
range), and a window that started at the preamble would then miss a preamble
that starts high. With ``LATENCY`` from one beat below to one beat above the
round trip the preamble's first beat lies at window bit 0 to 3, so a pattern
of up to 29 beats finds it at every DQS offset.

A DRAM drives no preamble between seamless reads, so the block spaces the
gate reads of a position. After a gate read is accepted at clock ``t``, the
next gate read is presented at clock ``t + 1 + GATE_CFG.GAP`` at the
earliest, and ``16 * GAP`` UI lie between the two bursts. ``GAP`` must make
that space at least the read preamble plus the read postamble. The reset
value gives 16 UI, which covers the longest DDR5 setting (a 4 tCK preamble
and a 1.5 tCK postamble, 11 UI). With ``GAP`` 0 the reads are issued back to
back and only the first of them is preceded by a preamble.

=====  ====================  ======================================  ===============
Phase  Positions             Receive-enable code of group g          Traffic
=====  ====================  ======================================  ===============
beat   2                     ``B * 2^FINE_W + p``, with ``p`` 0 and  ``READS`` reads
                             then ``2^(FINE_W-1)``
fine   at most               one step up its window per position     ``READS`` reads
       ``2^(FINE_W+1) + 1``
=====  ====================  ======================================  ===============

The pattern ``P`` is bits 0 to ``PAT_LEN - 1`` of ``GATE_PATTERN``, and ``e0``
is the index of its lowest set bit. DQS is low before the preamble, so ``e0``
is the first rising edge. ``PAT_LEN`` must lie between 1 and 32 and ``P`` must
hold a 1, otherwise no read matches and every group fails. A window matches
at offset ``o`` when its bits ``o`` to ``o + PAT_LEN - 1`` equal ``P`` bit for
bit. The offset of a group at a position is the lowest ``o`` from 0 to
``32 - PAT_LEN`` at which the window of the position's first read matches.

The beat search always runs both positions, fine phase ``p = 0`` first and
then ``p = 2^(FINE_W-1)``. A group is clean at a phase when it has an offset
``o`` there and the window of every read of the position equals the first
read's window in bits ``o`` to ``o + PAT_LEN - 1``, so that every read
matches at ``o``. Bits below ``o`` are not compared, so a glitch before the
preamble that comes in some reads and not in others leaves the phase clean
when the first read's lowest match is the preamble. A glitch produces a
match only when the glitch and the preamble together read as the pattern,
as a glitch two beats before the one-clock preamble does with a toggling
pattern that ends inside the burst. Such a glitch and the preamble differ
only at the burst's end, so a pattern that runs one beat past the burst
(``PAT_LEN = PRE_BEATS + 17``, the last bit being the postamble's first
beat) rejects it, and a shorter toggling pattern may take it for the
preamble: then the phase's offset lies at the glitch when the first read
holds it, and the phase is clean only when every read holds it. At a clean
phase the rising edge is expected within about half a UI of

``x0 = (B + o + e0) * 2^FINE_W + p - 2^(FINE_W-1)``.

A group keeps the clean phase with the lower ``x0``, phase 0 on a tie. It
therefore takes the half-UI phase when that phase is clean and phase 0 is
either not clean or has the larger offset. A group that is clean at neither
phase fails. The lower ``x0`` is the right choice because noise at a phase
near the DQS edges can only break the match of the true preamble. That moves
the lowest match later, by one UI or by whole periods of a toggling pattern,
while the phase half a UI away reads the preamble cleanly.

In the fine search each group that passed sweeps from ``max(x0 - 2^FINE_W, 0)``
to ``min(x0 + 2^FINE_W, 2^(RE_COARSE_W + FINE_W) - 1)`` as in the leveling
step. At code ``x`` the sample of a read is its window bit
``floor(x / 2^FINE_W) - B``, or 0 when that bit lies outside 0 to 31, and the
group votes 1 when more than half of the ``READS`` samples are 1. The edge
rules of the leveling step, with ``x0`` as the centre, give the edge ``E``.
The minimum of ``LVL_CFG.STABLE`` holds here with ``w`` the noise width of the
DQS samples, which is one more than their jitter in fine steps.

===============  ============================================  =============================
Group            Receive-enable code at the end of the step    Report
===============  ============================================  =============================
edge found       ``E - FRACTION``, or 0 when that is negative  none
no clean phase   its code at the step's start                  ``GROUP_FAIL``, ``FAIL_INFO``
no counted edge  its code at the step's start                  ``GROUP_FAIL``, ``FAIL_INFO``
===============  ============================================  =============================

The step ends with ``ITEM_FAIL`` when a group failed, otherwise with ``OK``.

Settle step
~~~~~~~~~~~

After the program has run for every enabled rank, the settle step runs the
tracking read loop (see "Read loop") on the block's own reads, one training
window per round, and then corrects the write codes from the oscillator. It
removes the drift that built up while later ranks trained, follows a drift
that is under way, and hands its phase and rate estimates to tracking.

Settle starts with the settle initialisation of the read loop for every
enabled rank and then runs exactly ``SETTLE_CFG.ROUNDS`` rounds (values below
``2^SETTLE_CHK.CHECK`` act as ``2^CHECK``). Each round clears all votes and
issues passes of ``TRAFFIC.N`` reads without compare, one pass to each
enabled rank in turn from the lowest (MRRs to ``PAT_MRA``, or ACT, RDs and
PRE when ``TRAFFIC.PAT_RD`` is set), until every enabled rank has had at
least ``SETTLE_CHK.READS`` reads in the round (0 acts as 64, and a pass with
``N`` of 0 counts as one read). It then waits until every read has been
compared and four more clocks, and runs one pass of the read loop. In the
first ``floor(ROUNDS / 4)`` rounds (of the effective ``ROUNDS``) the pass
leaves every rate unchanged (``R' = R``), so the innovations of the
acquisition are not taken for drift. The next round sets every rate to 0
before its pass, and the rounds from there on learn the rates. The pass
writes every read target of every enabled rank with the step limit off, and
the sequencer applies them in a training window, so a code moves to its
target in one window. The next round starts once no code is pending.

A target of a round is read by the next round. Under grants on a grid that
comes about one grant interval after the pass, and under prompt grants a few
hundred clocks after it, in either case about as long as the pass came after
the one before it. The targets of a round that holds the rates therefore lead
by the clocks since the previous pass, at most by the tracking lead (``U`` in
"Read loop"), so that a phase that the kept rate carries along its centre
reads a code inside the detector's range. The targets of the rounds that
learn the rates carry the tracking lead, because under slow grants a settle
target waits for its window as long as a tracking target does.

For the check, every lane keeps the sum ``Z`` of its innovations ``X`` over
the last ``2^CHECK`` rounds (``Z`` is cleared at the start of round
``ROUNDS - 2^CHECK + 1``, a round without a measurement adds 0). After the
last round the step is settled when every lane of every enabled rank has
``|Z| <= BOUND * 2^(12 + CHECK)``, that is an average innovation of at most
``BOUND / 16`` fine step. ``BOUND`` should be at least 4.5 times the standard
deviation of that average when the loop is locked (see "Read loop").

After the last round every enabled rank that has an oscillator baseline is
measured twice. After each set of measurements the block reads as a round
does (votes cleared, passes of ``TRAFFIC.N`` reads until every enabled rank
has ``SETTLE_CHK.READS`` reads, then the wait until every read has been
compared and four more clocks), the read loop runs one pass of tracking rules
on those votes (step limit off, whatever ``TRK_CFG.INTERVAL``, see "Read
loop"), and a training window applies the write and read targets (see
"Write loop"). Without such a rank the same reads, one such pass and one
training window follow the last round. Settle then ends and tracking starts
with the phases and rates that settle left. The read loop is not initialised
again.

Tracking moves a code by at most two steps a window, the drift of a grant
interval under the tracking ramp, so it keeps a code that settle hands over
behind the centre where it is. Each pass after the rounds therefore measures
the phases again rather than carrying them on the rates over the measurement
sets, whose two windows on the 8,000-clock grid would add the rate's error
over 16,000 clocks to every hand-off code.

===================================  ============  ===========================
Check after the last round           Result        Report
===================================  ============  ===========================
every lane within ``BOUND``          settled       none
some lane over ``BOUND``             not settled   ``IRQ_STATUS.ITEM_FAIL``,
                                                   ``FAIL_INFO`` with step 0
===================================  ============  ===========================

``ROUNDS`` covers the acquisition and the check. A lane's detector saturates
at ``DET_GAIN / 16`` steps, a saturated lane of a settle round measures at
least two steps, and its phase takes the share ``2^-KP_SHIFT`` of the
innovation in each round. A phase that is far off therefore moves by half the
larger of ``DET_GAIN / 16`` and two steps a round at ``KP_SHIFT`` 1, and
``ROUNDS`` must cover the rounds that bring the
largest expected offset under one step, the ``floor(ROUNDS / 4)`` rounds
without rate learning among them, plus the ``2^CHECK`` rounds of the check.
An offset that the rounds without rate learning leave is taken for drift by
the rounds after them.

A restart of tracking (``CTRL.TRK_EN`` set again after tracking stopped, see
"Stopping and restart") goes through settle in the same way, except that its
initialisation keeps the rates of tracking (see "Read loop"). Nothing is
predicted over the stop. The active codes have not moved during the stop, so
the first round measures the centre where the codes sit, whether or not the
drift went on. While the rounds hold the rates, the kept rates carry each
phase and lead each target along a drift that runs on, which moves two steps
in each round under the tracking ramp with grants every 8,000 clocks. The
round after them sets the rates to 0, as in every settle, because a drift
that stopped during the stop would leave rates that rounds under prompt
grants are too short to take back.

Settle counts as a step for the step timeout and for ``CTRL.ABORT``. On
either, a job of the settle step that is running is stopped, shadow writes
that have not yet been presented are dropped, and the step gives no result.
The step ends with ``STATUS.LAST_STATUS`` set to ``TIMEOUT`` or ``ABORTED``
and ``FAIL_INFO`` naming step ``END``, but writes no ``STEP_STATUS`` entry,
because settle has no program entry. Shadow codes already written stay pending
and are applied at the next window.

Tracking
~~~~~~~~

While the block tracks, a read loop and a write loop run side by side and
write their targets as shadow codes. Both loops keep a position and a drift
rate, and write targets extrapolated ``TRK_PRED.LEAD`` clocks ahead. A window
moves a code by at most two fine steps, so under a drift of two steps per
grant interval a code that is applied short of its target never catches up.
Firmware therefore sets ``LEAD`` to about one grant interval. The targets then
stay far enough ahead for every code to take its full two steps at each
window, and a code keeps the position relative to the centre that the first
windows after hand-off gave it. The update engine applies the targets at most
two fine steps per code per window, in a window of any type (see "Update
window"), and flags targets outside the code range as clamps. Results and
active codes stay readable.

Read loop
'''''''''

Votes are counted from every valid beat of every rank, which in service means
the controller's own traffic. A vote is taken on every valid transition as
defined in "Valid beats and edge samples", per (rank, lane), with the rank of
a lane taken from its group's ``rd_rank``. ``E`` is the number of early votes
and ``L`` the number of late votes of a lane's current collection,
``D = E - L`` and ``T = E + L``.

A collection takes exactly one measurement's worth of votes. The votes of a
clock are added to a lane while its ``T`` is below ``2^VOTES`` at the start of
that clock (``TRK_LOOP.VOTES``, 4 to 12, and ``SETTLE_CHK.VOTES`` from the
start of the first settle round to the end of the last one's window and from
the start of the first reads after the rounds to the end of settle), and
the lane is full from the clock in which ``T`` reaches ``2^VOTES``, so a full lane has ``T`` from ``2^VOTES``
to ``2^VOTES + 15``. ``H`` is the low 16 bits of the clock count of the clock
in which ``T`` first reached ``2^(VOTES - 1)``, the middle of the collection. A
collection is cleared (``D``, ``T`` and ``H`` restart from the next clock's
votes) when the lane's active read code changes, when a visit takes a full
lane's votes, at the start of every settle round and of the reads after
the rounds, and at every initialisation.

For every (rank, lane) the loop keeps a phase ``P`` in units of ``2^-16`` fine
step, and for every (rank, group) a rate ``R`` in units of ``2^-24`` fine step
per clock. Drift follows the group's DQS path, so the rate is shared by the
lanes of a group. The settle initialisation sets ``P`` to ``A * 2^16`` (``A``
as defined below for its visit) and clears the votes and ``Z``, in the settle
step of a program started by ``CTRL.START`` and in a restart of tracking
alike. When the program that starts tracking has no settle step
(``CTRL.SETTLE_EN`` 0), the same initialisation runs at the start of
tracking, also when an earlier program ended with settle. Its pass starts in
the clock before hand-off and its votes are cleared in that clock. An
initialisation counts as a restart when one has already run since the last
``CTRL.START`` or reset. A
restart keeps every ``R`` for the settle rounds that hold the rates (see
"Settle step") and clears the write loop's rates (see "Write loop"). Any
other initialisation sets ``R`` to 0.

A pass visits every lane of every enabled rank in turn, one (rank, group)
after the other. The first pass of tracking starts ``TRK_CFG.INTERVAL``
clocks after hand-off, the first clock of tracking, because the last pass of
settle came before settle's last window. Every later pass starts
``INTERVAL`` clocks after the start of the previous one (0 turns the read
loop off), or as soon as the previous pass and its shadow writes have ended
when that takes longer. A pass runs whether or not votes came, so every
target is rewritten at each interval, and a phase keeps advancing by its rate
through a gap in the traffic. ``t`` is the clock count at the start of the
pass and ``dt`` the number of clocks from the start of the loop's previous
pass (or the settle initialisation) to ``t``, saturated at 65535. A visit
takes the lane's collection as it stood two clocks before the visit, and with
it ``A``, the lane's active read code in the clock before that. A change of
code clears a collection only from the next clock, so ``A`` is the code under
which every vote of the collection was counted, also when the code changes in
the clock in which the collection is taken. Which of the votes of the clocks
during a pass its visits take is not specified.

At its visit each lane is updated as follows.
All divisions by powers of two round toward minus infinity, and ``R`` is the
group's rate before this pass.

============  ================================================================
Quantity      Value
============  ================================================================
``Pp``        ``P + floor(R * dt / 2^8)``
``age``       ``(t - H) mod 2^16``, read as a signed 16-bit number
``M``         ``A * 2^16 + floor(D * DET_GAIN * 2^12 / 2^VOTES)``, and in a
              settle round, when the lane is saturated and ``DET_GAIN`` is
              below 32, a further ``(32 - DET_GAIN) * 2^12`` in the
              direction of ``D``
``X0``        ``M - Pp + floor(R * age / 2^8)``
``X``         ``X0`` when the lane is full, otherwise 0, and 0 when the lane
              is saturated and ``X0`` has the sign opposite to ``D``
``P'``        ``Pp + floor(X / 2^KP_SHIFT)``, limited to
              ``+-(2^(CODE_W + 17) - 1)``
============  ================================================================

``DET_GAIN`` (``TRK_LOOP``, four fraction bits) is the detector's slope. Under
a jitter spread evenly over ``+-J`` steps, a lane offset by ``x`` steps from
its centre has ``D / T`` of about ``x / J``, so ``DET_GAIN`` should be
``16 J``, 48 for three steps. Because every measurement has the same number
of votes, the loop gain does not follow the traffic. The prediction of a full
lane is taken back to ``H``, so the age of its votes adds no lag.

A full lane is saturated when ``8 |D| >= 7 T``, that is when at least 15 of
every 16 votes fall on one side. Its measurement then only bounds the centre,
which lies at ``A * 2^16 + floor(D * DET_GAIN * 2^12 / 2^VOTES)`` or beyond it
on the side of ``D``. An innovation that points back from that bound is set
to 0, because a code led more than ``DET_GAIN / 16`` steps past the centre
would otherwise read as a centre ahead of the phase and wind the rate up. A
saturated lane still counts as full in ``n`` below, and a saturated ``X`` of
the sign of ``D`` is used in full.

A settle round takes a saturated centre at least two steps from the code.
On the 8,000-clock grid the tracking ramp moves two steps a round, and a rate
that starts from 0 must be learned against that drift. A centre taken at the
bound of a detector narrower than two steps corrects the phase by less than
one step a round (``KP_SHIFT`` 1), so on a channel of one step the phase
falls behind until the rate has wound up, and the rate then overshoots. Taken
two steps out, the phase keeps up while the rate is learned. Tracking passes,
and the passes of settle after its rounds, take the centre at the bound.

After the last lane of a (rank, group), with ``n`` the number of its full
lanes and ``S`` the sum of their ``X``, the group's rate and the targets of
its lanes are:

============  ================================================================
Quantity      Value
============  ================================================================
``R'``        ``R + floor(S * Q(n) / 2^(KR_SHIFT + 8))`` when ``n > 0``,
              otherwise ``R``, limited to ``+-(2^19 - 1)``
``U``         ``LEAD + floor(INTERVAL / 2)``, limited to 65535, and in a
              settle round that holds the rates the smaller of that and
              ``dt``
``F``         ``floor(R' * U / 2^8)``
``V``         ``P' + F`` of each lane
target        ``floor((V + 2^16 - 1) / 2^16)`` when ``F >= DIR_MIN * 2^12``,
              ``floor(V / 2^16)`` when ``F <= -DIR_MIN * 2^12``,
              ``floor((V + 2^15) / 2^16)`` otherwise or when ``DIR_MIN`` is 0
============  ================================================================

``Q(n)`` is the reciprocal of ``n`` in eight fraction bits: 256, 128, 85, 64,
51, 43, 37 and 32 for ``n`` from 1 to 8, so the rate follows the mean
innovation of the group's full lanes. A target is applied up to one interval
after its pass, so it aims half an interval beyond ``LEAD``. Once the lead
``F`` is at least ``DIR_MIN`` sixteenths of a step, the target rounds toward
the rate, which keeps a code at or ahead of its estimate. ``P'`` replaces the
lane's phase and ``R'`` the group's rate. In settle rounds, ``Z`` of the lane
adds ``X``.

The targets of the four or eight lanes of a group are written as one shadow
write of read codes, for every enabled rank, whatever the lanes' votes. A
write from a tracking pass is step-limited (``limit`` 1), a write from settle
is not (``limit`` 0), so the window that applies it moves a settle target in
full whatever its type.

When ``INTERVAL`` exceeds the length of a pass and the shadow port takes every
write at once, the read target of a (rank, group) is at most
``INTERVAL + RANKS * LANES + 16`` clocks old when a window applies it.

The loop is specified for these settings, the reset values of ``TRK_LOOP``
and ``SETTLE_CHK``, with about 0.04 controller reads per clock per rank. The
design description gives their budget.

=====================  =====
Field                  Value
=====================  =====
``TRK_CFG.INTERVAL``   1024
``TRK_LOOP.VOTES``     8
``TRK_LOOP.KP_SHIFT``  1
``TRK_LOOP.KR_SHIFT``  7
``TRK_LOOP.DET_GAIN``  48
``TRK_LOOP.DIR_MIN``   4
``TRK_PRED.LEAD``      8,000
``SETTLE_CFG.ROUNDS``  16
``SETTLE_CHK.CHECK``   2
``SETTLE_CHK.BOUND``   24
``SETTLE_CHK.READS``   64
``SETTLE_CHK.VOTES``   8
=====================  =====

The table holds the values for three steps of peak data jitter. On a channel
with ``J`` steps, ``DET_GAIN`` is ``16 J`` and the other fields keep these
values.

A read gives a lane about eight votes, all from one jitter draw. With these
settings a collection holds about 32 draws, and a locked lane's
average innovation over the four rounds of the check has a deviation of about
0.31 step, so ``BOUND`` 24 (1.5 steps) is 4.8 times that deviation.
``TRK_CFG`` bits 3:0 are kept for software that writes them and have no
effect.

Write loop
''''''''''

The write loop uses the DRAM's DQS oscillator against a baseline taken at the
end of training. At the end of each rank's write-eye step (status ``OK`` or
``ITEM_FAIL``) the block runs one oscillator measurement on the rank after
the step's exit range and before the step ends, and keeps each group's count
as its baseline ``C0`` together with the rank's active write codes ``W0``. A
baseline stays until reset or the rank's next write-eye step, and
``CTRL.START`` keeps it. A rank without a baseline has no write tracking and no
settle write correction.

One measurement of a rank runs the command-table range
``TRK_RANGES.OSC_START_IDX`` and ``OSC_START_CNT``, waits ``TRK_OSC.WAIT``
clocks after it ends, runs the range ``OSC_READ_IDX`` and ``OSC_READ_CNT``,
and waits until every read has been compared. Its MRRs give each group's
count ``C``, bits 7:0 from an entry with ``MRR_SLOT`` 0 and bits 15:8 from one
with ``MRR_SLOT`` 1, read as in "Mode-register reads". The count is taken to
stand for the drift at the middle of the wait, and ``age`` is the number of
clocks from then to the end of the measurement (``WAIT / 2`` rounded down,
plus the clocks from the start of the read range to the end of the
measurement). The read range starts in the clock in which the wait ends, and
the measurement ends one or two clocks after its last read is compared.

For every (rank, group) the loop keeps the last accepted count ``Y`` and a
rate ``V`` in units of ``2^-20`` count per clock. The baseline measurement
sets ``Y`` to ``C0`` and ``V`` to 0, and a restart of tracking sets ``V`` of
every group to 0. ``dt`` is the number of clocks from the end of the
measurement that gave the group its ``Y`` to the end of this one, saturated
at 65535. A count that the group rejects leaves ``Y`` in place, so the next
``dt`` of the group spans both measurements. ``s`` is the smallest number
that is at least ``KI_SHIFT`` and has ``dt <= 2^s``. For the next count of a
rank after one that came 65535 clocks or more after the rank's previous
measurement or was its first after a restart, unless the rank has taken a
baseline since, ``s`` is instead the smallest number that has ``dt <= 2^s``
and ``LEAD <= 2^s``. For each group, with ``G`` the signed ``TRK_GAIN``:

=========  ===================================================================
Quantity   Value
=========  ===================================================================
check      ``|C - C0| <= TRK_PRED.OSC_BOUND``, or ``OSC_BOUND`` is 0
``V'``     ``V`` when ``dt`` is 65535 or the count is the first that the
           group accepts after a restart, otherwise
           ``V + floor((C * 2^20 - Y * 2^20 - V * dt) / 2^s)``,
           limited to ``+-(2^19 - 1)``
``Y'``     ``C``
``N``      ``(C - C0) * 2^4 + floor(V' * (LEAD + age) / 2^16)`` in
           tracking, ``(C - C0) * 2^4 + floor(V' * (S + age) / 2^16)`` in
           settle, where ``LEAD + age`` and ``S + age`` are limited to
           65535
``B``      ``2^12 - 1`` when ``|V'| >= 2^8`` and ``V'`` and ``G`` have the
           same sign (``G`` of 0 counts as positive), 0 when
           ``|V'| >= 2^8`` and their signs differ, ``2^11`` when
           ``|V'| < 2^8``
``K``      ``floor((N * G + B) / 2^12)``, limited to
           ``+-(2^(COARSE_W + FINE_W) - 1)``
=========  ===================================================================

A group that passes the check takes ``V'`` and ``Y'``, and every lane of the
group gets the target write code ``W0 + K``. The group's targets are written
as one shadow write of write codes. A group that fails the check is not
changed at all: its state stays, no shadow write is made, and the block sets
the sticky ``TRK_STATUS.OSC_REJECT`` and ``IRQ_STATUS.ITEM_FAIL``. Such a count
is read through a lane outside its eye or comes from a faulty oscillator, and
applying it would move the group's write codes far from their centre.

``B`` rounds the target toward the drift once the rate is clearly non-zero
(``2^-12`` count per clock, about a quarter of the tracking ramp at four
counts per fine step), so a code that a window moves the whole way never
trails its estimate by a rounding. A slower rate rounds to nearest, because
the sign of a rate that small follows the noise of the counts. A count that
comes 65535 clocks or more after the group's ``Y`` gives no rate, so it only
sets ``Y``. This is usually the case at the first settle of a program,
when a rank was measured last at its baseline and the later ranks' steps and
the settle rounds have run since (16 rounds on the 8,000-clock grid alone
take 128,000 clocks).
The first count that a group accepts after a restart is taken the same way
whatever its ``dt``, because the rate of tracking before the stop would stand
for drift that need not have happened while the loop was blind.
The settle of a program and the start of tracking do not clear ``V``, so
tracking starts with the rate that settle left.

A count ``dt`` clocks after the previous one corrects ``dt / 2^s`` of the
rate error. Up to ``2^KI_SHIFT`` clocks that is the loop's gain, and a longer
gap corrects between half and all of the error, never more.

When the first count of settle gives no rate, at a restart or at such a
first settle of a program, the two counts of settle are all that the hand-off
target can learn the rate from. The gain of the second count therefore
follows ``LEAD`` rather than ``KI_SHIFT``. With grants on a grid of about
``LEAD`` clocks the counts lie one grant interval apart, and the second count
takes nearly the whole rate of a drift that is under way. An error of one
count in it changes a target by about one count.

A settle target is applied in full by the next training window, so its lead
``S`` stands for the wait for that window. The block takes the interval ``I``
between the last two ends of settle's waits for a window (one wait per round
and one per measurement set, whether a window was needed or not), saturated at
65535 clocks, and sets ``S`` to the smaller of ``I`` and ``LEAD``. With grants
on a grid the rounds follow the grid, so ``I`` is one grant interval. With
prompt grants ``I`` is about one round. ``S`` is 0 on a rank that has had
neither a tracking measurement nor a count without a rate since its baseline,
because the first count after a baseline turns any drift or shift since the
baseline into rate, and a lead would extrapolate it. This is the case at the
first settle of a program whose first count comes less than 65535 clocks
after the baseline. When the first count of settle gives no rate, the second
count is led by the rate that the two counts of settle give.

``TRK_CFG.KI_SHIFT`` sets the rate gain of this loop, and suits it when it
is about ``log2`` of a rank's measurement period plus 3. ``G`` converts a
count difference into fine steps with 8 fraction bits (64 at four counts per
fine step).

Write error is measured against the lane's trained write centre (the
``CENTRE`` field of its write ``RESULT`` word) plus the channel's write drift
since the rank's baseline, because the oscillator sees drift only. With
``PERIOD`` 2,000, ``WAIT`` 200, two ranks, ``KI_SHIFT`` 14 and ``LEAD`` 8,000,
under the tracking ramp with grants on a fixed grid of 8,000 clocks, the write
error stays within the tracking target of three fine steps whenever the ramp
starts, as long as its counts are read through lanes inside their eyes. After
a settle whose windows come on the grant grid it stays within that target from
the hand-off on. This holds for the settle of a program under a ramp that
starts with settle, and for a restart whether the drift came to rest during
the stop or runs on at the ramp's rate. Under prompt grants the second count
of settle follows the first closely and learns only a small part of the rate,
so tracking learns the rest after the hand-off (see the design description).
A grant that comes ``d`` clocks after its slot adds ``d / 4,000`` steps, which
are not recovered. When a set of measurements fits in ``PERIOD``, the count behind a
write target is at most ``PERIOD`` plus the length of one set old when a
window applies it, so with ``PERIOD`` 2,000, ``WAIT`` 200 and two ranks it is
at most about 2,500 clocks.

In tracking, a measurement set starts at hand-off and then every
``TRK_OSC.PERIOD`` clocks (0 turns the write loop off), independently of
windows. A set measures every enabled rank that has a baseline, one rank at a
time, each rank in turn after the one measured last (rank 0 first after
hand-off). When the period expires before a set is done, the ranks still
pending stay pending and the new set is added to them, so no rank is starved,
but the counts are only fresh at every window when a set fits in the period.
These jobs have lower priority than the sequencer's and may run while a
tracking window is requested.

Stopping and restart
''''''''''''''''''''

A pass or job can start up to the clock in which the APB write that clears
``CTRL.TRK_EN`` completes, and none starts after that clock. An oscillator
measurement that starts in that clock presents the first command of its start
range in the fifth clock after it, when the range begins with a command. A
measurement whose first command is presented by that fifth clock may
therefore still run as a job in progress. A job in progress runs to its end
and its reads are compared. An oscillator
measurement whose start range has been requested is one job: it waits
``TRK_OSC.WAIT`` clocks and runs its read range as usual, and its count is
then dropped, so it changes neither the loop's state nor
``TRK_STATUS.OSC_COUNT``. Pass and measurement results that have not yet been
presented as shadow writes are dropped, and shadow codes already written stay
pending until the next window of any type.

A tracking request that has not been acknowledged is withdrawn. A tracking
window that the controller has acknowledged runs on by the rules of "Update
window" until every pending group has been applied once or ``WIN_LEN`` groups
have been applied, and ``phyupd_req`` then falls. After that window no code
changes and no window is requested until tracking restarts or firmware
requests one. ``STATUS.TRACKING`` falls once the jobs and the window have ended
and every read has been compared.

A request of ``CTRL.APPLY`` that is still pending when the stop begins is
withdrawn in the same way, because while it waits for its grant the block
presents no new command, and a controller that never grants would keep the
job in progress from ending. ``phyupd_req`` is 0 from the second clock after
the clock in which the APB write that clears ``CTRL.TRK_EN`` completes, unless
``phyupd_ack`` was 1 with the request in the clock between or earlier, and
such an acknowledged window runs on as above. No window is requested until
the stop has completed, so the stop ends without a grant once the job in
progress has ended and its reads have been compared. The codes of the request stay pending, and the request is
raised again once the stop has completed (with ``phyupd_type`` 2 after
``STATUS.TRACKING`` has fallen, unless tracking is restarted through settle).

Tracking resumes only through settle, because the codes drift while the loops
are stopped. Its settle starts the read loop's phases from the active codes
and carries them on the rates of tracking only until they are acquired, and it
starts the write loop without a rate, so tracking resumes from what is
measured after the stop. Once tracking has run since the last ``CTRL.START``
or reset, a write that sets ``CTRL.TRK_EN`` while the block is idle, or while
``STATUS.TRACKING`` is still 1 after a stop, restarts it: when the stop has
completed, the settle step runs for every enabled rank under training rules
(``STATUS.BUSY`` 1, windows of ``phyupd_type`` 0) and tracking windows resume
after it. ``IRQ_STATUS.PROG_DONE`` is set when the settle step hands over.
A ``CTRL.START`` instead runs its program first, as usual.

Tracking status
'''''''''''''''

``TRK_STATUS`` reads:

=====  ==========  =====================================================
Bits   Field       Meaning
=====  ==========  =====================================================
1:0    STATE       0 idle, 1 baseline measurement, 2 settle, 3 tracking
2      SETTLE_OK   every lane was within ``SETTLE_CHK.BOUND`` at the
                   check of the last settle
3      OSC_REJECT  an oscillator count failed the check since the last
                   ``CTRL.START`` or reset (sticky)
7:4    BASELINE    bit r: rank r has an oscillator baseline
15:8   ROUNDS      rounds of the current or last settle step
31:16  OSC_COUNT   last oscillator count of group 0 of rank 0
=====  ==========  =====================================================

Timeout, abort and cleanup
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each step counts clocks from its first cycle ``S``. In cycle
``S + STEP_TIMEOUT`` (a bound of 0 acts as 1) the step ends with status
``TIMEOUT``, ``IRQ_STATUS.TIMEOUT`` and ``STEP_STATUS`` are set, ``FAIL_INFO``
names the step with item 0, and cleanup starts. ``CTRL.ABORT`` does the same
with status ``ABORTED`` one cycle after the write, and wins when both fall in
one cycle. A command presented in the clock in which a step ends may be the
step's last or cleanup's first. An abort between steps ends the program with
``IRQ_STATUS.ABORTED`` and no step status. An abort in the clocks between a
step's last command or window and the next step's first command may end either
step or fall between them. Abort is ignored while idle, during cleanup and
while tracking. A step of an unknown type ends at once with ``STEP_FAIL``, and
``FAIL_INFO`` names its type with item 0.

Cleanup withdraws a window request that has not been acknowledged (or finishes
the application cycle in progress), stops issuing after the command already
presented is accepted, waits until every read has been compared, closes a row
that the step opened with a PRE of its bank, runs the step's exit range, and
writes the swept codes back to their values at the step's start as a pending
update, applied at the next window. An exit range that was stopped part way is
run again from its first entry, and one that has run to its end is not run
again. A range has run to its end once its last entry has been taken, that is
once its last command has been accepted or, when its last entry is a
``WAIT``, once that ``WAIT`` has started. A ``WAIT`` entry starts in the clock
in which a command in its place could first have been presented, and a
``WAIT`` that has started runs out before cleanup presents anything, so
running the range again would only repeat commands that the DRAM has taken.
A stop in the clock in which that ``WAIT`` starts may find the range run to
its end or not, as a command presented in the clock in which a step ends may
be the step's or cleanup's. The program then stops and ``STATUS.BUSY`` falls.

The write-back applies only while the step's body runs. The body of a leveling,
gate, read-eye or write-eye step ends in the clock in which the step reports
its status, which follows the shadow writes of its final codes (and, for an eye
step, the writes of its result and eye-map words) and comes before the request
of the window that applies those codes. A stop between the step's last compare
and the request of the window of its final codes may find the body running or
ended. A step that ends with ``ABORTED`` or ``TIMEOUT`` in that clock or later
keeps its final codes and its results. The window of the final codes is ended
as described above, so the codes that it has applied stay and the others stay
pending until the next window, and cleanup runs the exit range by the rule
above. An abort or a timeout during the write eye's oscillator measurement lets
that measurement run to its end, and the rank keeps the baseline it gives. The
measurement begins a few clocks after the exit range has run to its end and
before its first command is presented. A stop that falls after the exit
range's last command has been accepted and before that first command may
therefore find the measurement begun or not. Either the whole measurement is
sent, as the only commands first presented after the stop, or none of it is
sent and the rank keeps the baseline it had. The
latency step writes the read codes back to their values at its start as the
last part of its body, and cleanup repeats that write-back if it has not
completed, so its read codes always return to those values.

The PRE that closes a row left open by a stopped job keeps the spacing of the
command table, because firmware uses ``WAIT`` for DRAM timing that the
controller does not enforce. It is presented no earlier than ``W + 1`` clocks
after the acceptance clock of the last accepted command, where ``W`` is that
command's ``WAIT`` (0 for training traffic, ``GATE_CFG.GAP`` after a gate
read that is not the last of its job), and not before a ``WAIT`` entry that
has started has run out. It is also presented only after the clock in which
the last read of the block is compared. A read accepted at clock ``t`` is
compared in clock ``t + floor(L / 16) + 3``, where ``L`` is the latency in
beats at which it is compared (``LATENCY`` of the rank, the candidate of a
latency read, or ``B`` of a gate read). The same rule holds for a settle job
that an abort or a timeout stops.

The withdrawal includes a request raised by ``CTRL.APPLY``, and
``phyupd_req`` is 0 no later than the second clock after the step ends. No
window is requested while cleanup runs. The codes of a withdrawn
``CTRL.APPLY`` stay pending, and its request is raised again when cleanup has
completed.

Cleanup has its own bound, ``CLEANUP_TIMEOUT`` clocks. If it expires (for
example because the controller never accepts a command that is presented),
``STATUS.STUCK`` and ``IRQ_STATUS.STUCK`` are set. Cleanup still goes on, the
stalled command stays presented, and ``CTRL.START`` is refused until cleanup
completes or the block is reset.

Reset
-----

Reset returns every code (shadow and active) to its reset value, every
register to its reset value, empties the ledger, ends any program and drops
``phyupd_req``. While ``rst_n`` is 0, ``pready``, ``cmd_valid`` and
``phyupd_req`` are 0 and the block accepts no transfer. An APB access may start
in the first cycle after reset. Reset is applied only while the PHY's codes
are not in use, because it moves them outside a window. Reset does not reach
the DRAM or the controller, so a row or a training mode may still be set; the
first program after reset starts with the clean-up table step. Read data that
arrives after reset for reads issued before it is ignored.

Registers
---------

All registers are 32 bits wide at word addresses. Reserved bits read 0 and
ignore writes. Writes honour ``pstrb`` except in the code window.

Access rules
~~~~~~~~~~~~

* An access completes in 1 to 4 cycles after the setup phase, except that a
  read of the results or eye-map memory that meets engine writes to the same
  memory waits until the engine's burst ends (at most ``LANES + 4`` cycles).
  Engine writes win because the engine cannot stall.
* A read or write of an unmapped address, and a write to a read-only register,
  completes with ``pslverr`` and has no effect.
* While ``STATUS.BUSY`` or ``STATUS.TRACKING`` is 1, a write to any
  configuration register (``TRAFFIC`` to ``SETTLE_CHK``, the program, the
  table, the lane registers, the code window) completes with ``pslverr`` and
  has no effect. ``CTRL`` and ``IRQ_*`` stay writable.
* ``CTRL.START`` while busy, tracking or stuck completes with ``pslverr`` and
  the whole write has no effect.
* A firmware write to the code window and a shadow write by a step never meet,
  because the window is refused while a step runs.
* When a status event and a W1C write of the same ``IRQ_STATUS`` bit fall in
  one cycle, the bit stays set.
* While busy or tracking, a ``CTRL`` write without ``START`` changes only
  ``ABORT`` and ``TRK_EN``.
* A read that meets engine writes to the same memory completes in the first
  cycle without an engine write, and returns the old or the new value of a
  word written in that burst.
* Addresses of ranks, lanes, groups or code indices that the build does not
  have are unmapped.
* Fields without a stated reset value reset to 0, except ``LANE.PRBS_SEED``
  (0x7FFF) and ``CTRL.RANK_EN`` (every present rank).
* ``START`` clears ``STEP_STATUS``, ``GROUP_FAIL`` and ``STATUS.LAST_STATUS``.
  ``LAST_STATUS`` holds the status of the last step that reported one, and an
  abort between steps leaves it unchanged.
* Every field of a table or program word reads back as written, whatever its
  type. Bits outside the fields read 0. Code-window bits above the code's width
  are ignored.

Map
~~~

===========  =====================  ====  =======================================
Address      Name                   Type  Fields
===========  =====================  ====  =======================================
0x0000       ``ID``                 RO    0x474C5901
0x0004       ``BUILD``              RO    [2:0] RANKS, [12:8] GROUPS,
                                          [19:16] GROUP_BITS, [27:24] FINE_W
0x0008       ``CTRL``               RW    [0] START (W1, reads 0), [1] ABORT (W1,
                                          reads 0), [2] APPLY (W1, reads 0),
                                          [3] TRK_EN, [4] SETTLE_EN,
                                          [11:8] RANK_EN
0x000C       ``STATUS``             RO    [0] BUSY, [1] TRACKING, [2] DIRTY (a
                                          shadow code differs from its active
                                          code or a shadow write is on its
                                          way), [3] WINDOW (``phyupd_req``),
                                          [4] STUCK, [10:8] PROG_IDX,
                                          [13:12] RANK, [19:16] STEP,
                                          [22:20] LAST_STATUS
0x0010       ``IRQ_STATUS``         W1C   [0] PROG_DONE, [1] ITEM_FAIL,
                                          [2] STEP_FAIL, [3] TIMEOUT,
                                          [4] ABORTED, [5] STUCK, [6] ACK_DROP,
                                          [7] CLAMP, [8] APPLY_DONE
0x0014       ``IRQ_ENABLE``         RW    same bits as ``IRQ_STATUS``
0x001C       ``FAIL_INFO``          RO    last failed item, the highest-numbered
                                          group when several fail in one step
                                          (a failed lane is not reported
                                          here): [7:0] group, or the
                                          number of arrived lanes of a failed
                                          latency step, [8] is group,
                                          [11:10] rank, [15:12] step
0x0020       ``TRAFFIC``            RW    [5:0] N (1 to 32, reset 8),
                                          [11:8] PASSES (1 to 15, reset 3),
                                          [12] PAT_RD, [23:16] PAT_MRA (reset 31)
0x0024       ``LAT_RANGE``          RW    [9:0] LO, [25:16] HI (HI - LO below 32)
0x0028       ``STEP_TIMEOUT``       RW    clocks, reset 0x000F_FFFF
0x002C       ``CLEANUP_TIMEOUT``    RW    [15:0] clocks, reset 4096
0x0030       ``WINDOW``             RW    [9:0] WIN_LEN (reset 64),
                                          [25:16] ERR_THRESH (reset 0)
0x0034       ``VREF_CFG``           RW    [3:0] NOMINAL, [8:4] COUNT (1 to 16)
0x0038       ``RDPAT``              RW    [7:0] SEED0, [15:8] SEED1
0x003C       ``TRAIN_ROW``          RW    [17:0] ROW, [28:24] BANK
0x0040       ``TRAIN_COL``          RW    [10:0] COL
0x0044       ``LVL_CFG``            RW    [5:0] FB_DELAY (1 to 63),
                                          [11:8] STROBES,
                                          [15:12] STABLE (reset 4)
0x0048       ``GATE_CFG``           RW    [3:0] READS, [9:4] PAT_LEN,
                                          [15:12] PRE_BEATS, [23:16] FRACTION,
                                          [27:24] GAP (reset 1)
0x004C       ``GATE_PATTERN``       RW    bit i: DQS expected at beat i of the
                                          window that starts at the preamble
0x0050       ``TRK_CFG``            RW    [3:0] spare (no effect),
                                          [7:4] KI_SHIFT, [31:16] INTERVAL
0x0054       ``TRK_OSC``            RW    [15:0] PERIOD, [31:16] WAIT
0x0058       ``TRK_GAIN``           RW    [15:0] signed gain, 8 fraction bits
0x005C       ``SETTLE_CFG``         RW    [7:0] ROUNDS
0x0060-006C  ``VREF_LIST[0..3]``    RW    byte j of word i is point 4i+j, [6:0]
0x0070-007C  ``LATENCY[rank]``      RW    [9:0] round trip in beats
0x0080       ``TRK_STATUS``         RO    tracking state
0x0084       ``TRK_RANGES``         RW    [4:0] OSC_START_IDX,
                                          [10:5] OSC_START_CNT,
                                          [20:16] OSC_READ_IDX,
                                          [26:21] OSC_READ_CNT
0x0088       ``TRK_PRED``           RW    [15:0] LEAD (clocks, reset 4500),
                                          [31:16] OSC_BOUND (counts, reset 0,
                                          0 turns the check off)
0x0094       ``TRK_LOOP``           RW    [3:0] VOTES (reset 8),
                                          [7:4] KP_SHIFT (reset 1),
                                          [11:8] KR_SHIFT (reset 7),
                                          [23:16] DET_GAIN (reset 48),
                                          [31:24] DIR_MIN (reset 4)
0x0098       ``SETTLE_CHK``         RW    [2:0] CHECK (reset 2),
                                          [15:8] BOUND (reset 24),
                                          [23:16] READS (reset 64),
                                          [27:24] VOTES (reset 8)
0x00A0-00AC  ``STEP_STATUS[rank]``  RO    entry e in [4e+2:4e], step status
0x00B0-00BC  ``GROUP_FAIL[rank]``   RO    bit g: group g failed in the last run
0x0100-013F  ``PROG[e]``            RW    word 0: [3:0] TYPE, [12:8] ENTRY_START,
                                          [21:16] ENTRY_COUNT; word 1:
                                          [4:0] MID_START, [13:8] MID_COUNT,
                                          [20:16] EXIT_START, [29:24] EXIT_COUNT
0x0200-03FF  ``TABLE[i]``           RW    16 bytes per entry; word 0:
                                          [2:0] TYPE, [3] PRE_ALL, [4] MRR_SLOT,
                                          [15:8] WAIT, [23:16] MR_ADDR,
                                          [31:24] MR_DATA; word 1: [17:0] ROW;
                                          word 2: [10:0] COL, [20:16] BANK;
                                          word 3 reserved
0x0400-07FF  ``LANE[l]``            RW    [14:0] PRBS_SEED, [16] WR_INVERT,
                                          [17] RD_LFSR_SEL, [18] RD_INVERT
0x0800-09FF  ``MRR_VALUE``          RO    0x800 + 0x80 rank + 4 g:
                                          [7:0] slot 0, [15:8] slot 1
0x2000-3FFF  ``RESULT``             RO    0x2000 + 0x800 rank + 0x400 kind
                                          + 4 lane (kind 0 read, 1 write)
0x4000-5FFF  ``EYE_MAP``            RO    0x4000 + 0x800 rank + 0x40 g
                                          + 4 point
0x8000-BFFF  ``CODE``               RW    0x8000 + 0x1000 rank + offset + 4 i
===========  =====================  ====  =======================================

Step types: 0 ``END``, 1 ``TABLE``, 2 ``LATENCY``, 3 ``WLVL``, 4 ``GATE``,
5 ``READ_EYE``, 6 ``WRITE_EYE``. Step status: 0 none, 1 ``OK``,
2 ``ITEM_FAIL``, 3 ``STEP_FAIL``, 4 ``TIMEOUT``, 5 ``ABORTED``.
Table types: 0 ``ACT``, 1 ``RD``, 2 ``WR``, 3 ``PRE``, 4 ``MRW``, 5 ``MRR``,
7 ``WAIT``.

Result and eye-map words
~~~~~~~~~~~~~~~~~~~~~~~~

A ``RESULT`` word holds [8:0] LEFT, [17:9] RIGHT, [26:18] CENTRE and
[29:27] STATUS (0 not trained, 1 centred, 2 failed). A failed lane's word reads
LEFT, RIGHT and CENTRE as 0. A centre lies between its lane's edges, which are codes
of the sweep, so it is never outside the code range. Codes that tracking
carries past the range are reported by ``IRQ_STATUS.CLAMP`` and leave the
result words unchanged. An ``EYE_MAP`` word holds [8:0] the narrowest width in
fine steps (0 when closed), [12:9] the number of live lanes and [15] VALID.
Words that no step has written since reset, or since a ``START`` whose
``RANK_EN`` included their rank, read 0. Both memories are readable at any
time, including while tracking runs and while later ranks train.

Code window
~~~~~~~~~~~

Offsets inside a rank's 4 KiB page: 0x000 read codes (4 per lane), 0x400
write launch codes, 0x800 receive-enable codes (4 per group), 0x880 write DQS
codes, 0x900 Vref codes. A read returns the active code, right-aligned. A
write, allowed only while the block is idle, writes the shadow code (with
``pstrb`` all ones, otherwise it is refused), and the code is applied at the
next window. ``CTRL.APPLY`` requests that window (``phyupd_type`` 2), and
``IRQ_STATUS.APPLY_DONE`` is set when nothing is pending any more. A program
that is started while the request waits for its grant withdraws it at an
abort or a timeout (see "Timeout, abort and cleanup"). This path
restores codes at warm boot and presets the codes of steps not under test.
