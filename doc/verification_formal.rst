Formal verification
===================

The invariants that simulation checks least reliably are proved with
SymbiYosys on the proof build (``RANKS`` 2, ``GROUPS`` 2, ``GROUP_BITS`` 4,
``FINE_W`` 4, ``LEDGER_DEPTH`` 4). The same properties are carried as
concurrent assertions by the bound checkers of the test plan.

Formal proofs
-------------

Each proof has a wrapper ``dv/formal/gly_fv_<name>.sv`` and a SymbiYosys file
``dv/formal/<name>.sby``. The wrapper instantiates the units under proof with
their interfaces at the proof size and drives every unit input from a free
input of its own. The property is written as immediate assertions over
registered helper state in the wrapper. Reset is asserted in the first cycle
and may be asserted again in any later cycle. Nothing is checked in a cycle
of reset or at the edge at which reset acts.

``make formal`` runs the five proofs and ends with the line
``formal: N passed, N failed``. A proof that fails, errors, ends undecided or
runs past its timeout of 600 s counts as failed. Each proof prints its status,
engine and run time on one line. Work directories are placed under
``build/formal``.

All five proofs are unbounded. The k-induction proofs pass their base case
and their induction step at the depth given.

.. list-table::
   :header-rows: 1
   :widths: 16 26 22 20 16

   * - Proof
     - Units
     - Engine
     - Method
     - Run time
   * - ``window``
     - ``gly_upd``
     - abc pdr
     - PDR
     - 13 s
   * - ``carry``
     - ``gly_upd``
     - smtbmc yices
     - k-induction, depth 6
     - 4 s
   * - ``step``
     - ``gly_upd``
     - smtbmc yices
     - k-induction, depth 6
     - 76 s
   * - ``reads``
     - ``gly_cmd``, ``gly_cmp``
     - smtbmc bitwuzla
     - k-induction, depth 3
     - 23 s
   * - ``progress``
     - ``gly_seq``, ``gly_upd``
     - smtbmc bitwuzla
     - k-induction, depth 4
     - 5 s

Window invariant
~~~~~~~~~~~~~~~~

Every code output of ``gly_upd`` (read, write launch, receive enable, write
DQS and Vref) changes at a rising edge only if ``phyupd_req`` and
``phyupd_ack`` were both 1 in the cycle before that edge. The acknowledge,
both window requests, the withdrawal, the pause, ``WINDOW.WIN_LEN``,
``CTRL.APPLY`` and all five shadow-write ports with their limit inputs are
free, and no interface rule is assumed. The proof does not cover the window
length limit or the request and acknowledge protocol, which the bound checkers
check.

Atomic carry
~~~~~~~~~~~~

One code is chosen by free inputs that are held for the whole run (rank,
group, kind and lane), so the proof holds for every code. The wrapper keeps
its own shadow value of that code from the accepted shadow writes, with a
negative value taken as 0 and a value above the range of its kind taken as
the top of the range. When the code changes, its new value (coarse and fine
as one number) must equal the shadow value as it stood three cycles before
the change when the code's limit flag was clear two cycles before the change,
which is when the step is computed. When the flag was set it must equal the
old value moved toward that shadow value by the smaller of the distance and
2. A write accepted in the last two cycles before its group is
picked is applied in the next window, and this lag is part of the rule. A
fine field written without its coarse field, or in another cycle, breaks the
rule. Inputs are free as in the window proof. The order in which groups are
applied and the clamp event are not covered.

Step limit
~~~~~~~~~~

The property is stated on the limit flags of the shadow codes, not on the
window type. Each shadow port has a free limit input, and the wrapper keeps
the limit of the last accepted write to every code. The following are
proved:

* When a code changes and its limit flag was set two cycles before, when the
  step was computed, it is no more than 2 fine steps from its value before
  the window.
* The codes of one (rank, group) change in at most one cycle of any window.
* Every limit flag equals the limit of the last write accepted for its code
  two cycles before (0 after reset).

Together these bound every move toward a tracking target to two fine steps
per window, whatever the window type. Inputs are free as in the window
proof. A write that leaves a code unchanged is not visible at the ports and
is not counted.

Read accounting
~~~~~~~~~~~~~~~

``gly_cmd`` and ``gly_cmp`` are connected through the ledger interface. Both
job masters, ``cmd_ready``, the read data, the DQS samples, the latency
controls and the configuration are free. The wrapper keeps its own timebase,
counts of accepted and retired reads, and a queue with the due clock and rank
of every outstanding read. A due clock is the acceptance clock plus the
read's latency in clocks. The latency is predicted from the job: the rank's
``LATENCY`` for table, read, write and vote jobs,
``LATENCY - GATE_CFG.PRE_BEATS - 1`` (not below 0) for gate jobs, and
``LAT_RANGE.LO`` plus one for every second read of a latency job.

The following are proved:

* ``ldg.now`` equals the wrapper's timebase.
* At most ``LEDGER_DEPTH`` reads are outstanding.
* Every pop has a read behind it, comes exactly when
  ``ldg.now == due_clk + RETIRE_LAG`` for the oldest outstanding read, and
  shows that read's due clock and rank.
* No outstanding read reaches its retire clock without a pop.

The assumptions are the rules that the masters and registers keep:

* a job request is held with its fields until it is accepted,
* a job names a rank below ``RANKS``,
* ``LAT_RANGE.HI - LAT_RANGE.LO`` is below 32 when ``HI`` is not below ``LO``,
* a job whose first read has a lower latency than the previous read starts
  only when no read is outstanding, because the ledger retires in push order.

The compare data path, the other fields of a ledger entry and the rule that
no read is outstanding while ``phyupd_ack`` is 1 are not covered.

Bounded progress
~~~~~~~~~~~~~~~~

``gly_seq`` runs with ``gly_upd``. The step engines, the command unit's
answers, the compare idle flag, the latency and tracking answers, the other
four shadow writers, the acknowledge and the configuration are free.
``STEP_TIMEOUT`` and ``CLEANUP_TIMEOUT`` are held for the whole run at values
from 0 to 12. Let ``T`` be ``STEP_TIMEOUT`` and ``C`` be ``CLEANUP_TIMEOUT``,
each taken as 1 when it is 0. A step starts in the first cycle ``S`` in which
the sequencer's step flag is set, and a settle step is the one that runs with
``STATUS.STEP`` of 0.

The following are proved:

* A program step raises ``step_end`` no later than ``S + T``. If it is still
  running in that cycle it ends there with a timeout or an abort.
* ``ev_timeout`` rises only in cycle ``S + T`` of a program or settle step.
* Every ``step_end`` belongs to a running step, and steps never overlap. A
  settle step raises ``step_end`` only when it ends with a timeout or an
  abort.
* A settle step still running in ``S + T`` raises ``step_end`` there and ends
  with a timeout or an abort.
* After the cycle ``X`` of a ``TIMEOUT`` or ``ABORTED`` end, ``evt.busy`` is 0
  or ``evt.stuck`` is 1 by cycle ``X + C``. The constant above
  ``CLEANUP_TIMEOUT`` is therefore 0. ``ev_stuck`` rises only in ``X + C``.

Progress after ``STUCK``, which may stall for as long as the controller holds
``cmd_ready`` low, and the length of a whole program are not covered.

Strengthening
~~~~~~~~~~~~~

The k-induction proofs carry extra assertions that tie the internal state of
the units to the wrapper's helper state. They are proved together with the
property and are left out when ``FV_PROPERTY_ONLY`` is defined. Some of them
name states by their position in an enumeration: the state of ``gly_seq``,
the idle state of ``gly_upd`` and the table phase of the command generator
in ``gly_cmd_gen``. When one of these enumerations is reordered the positions in
the wrappers must follow, otherwise the proof fails.

Fault checks
~~~~~~~~~~~~

``make -C dv/formal mutants`` applies each fault below to a copy of the unit
under ``build/formal/mutants`` and runs the proof as a bounded search with
bitwuzla, without the strengthening. A fault is caught when a counterexample
is found.

.. list-table::
   :header-rows: 1
   :widths: 12 18 45 25

   * - Proof
     - Unit
     - Fault
     - Failing check, cycle
   * - ``window``
     - ``gly_upd``
     - the active array is written without ``phyupd_ack``
     - window invariant, 8
   * - ``carry``
     - ``gly_upd``
     - a tracking step down keeps the coarse field (no borrow)
     - exact new value, 8
   * - ``step``
     - ``gly_upd``
     - the step limit is 3
     - distance from the base, 8
   * - ``reads``
     - ``gly_cmd_ledger``
     - the ledger admits a read when full
     - outstanding reads, 10
   * - ``reads``
     - ``gly_cmp``
     - reads retire one clock late
     - missed retire clock, 8
   * - ``progress``
     - ``gly_seq_timer``
     - a timer expires one clock late
     - cleanup bound, 4
   * - ``progress``
     - ``gly_seq``
     - the step timer is not restarted at a program step
     - step bound, 5
