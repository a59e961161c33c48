Harmattan-DPC interface
=======================

``hm_dpc_top`` is the droop-response and power-capping controller of the
accelerator die. It has one clock, one asynchronous active-low reset, an APB4
slave for configuration and telemetry, the issue handshake of the 32 engines,
the codes of the 16 droop sensors, the clock-stretch request, the voltage
target port toward Harmattan-MPM, the PLL ratio port and an interrupt. Every
input except ``rst_ni`` and ``pll_lock_i`` is synchronous to the rising edge
of ``clk_i``, and every output comes from flops on ``clk_i``.

In this note "cycle c" is the clock cycle in which an input is seen at a rising
edge, and "from cycle c+1" means the value a flop takes at the edge that ends
cycle c. The unit behind each port is described in its own document: the
droop document (``hm_dpc_sense`` and ``hm_dpc_droop``), the grant document
(``hm_dpc_grant``) and the power document (``hm_dpc_energy``,
``hm_dpc_limit`` and ``hm_dpc_pstate``). This note gives what the pins and the
registers show, and leaves the unit rules to those documents.

Ports
-----

Sizes are those of the shipped build: ``NUM_ENGINES`` is 32 and
``NUM_SENSORS`` is 16 (see `Small build`_).

.. list-table::
   :header-rows: 1
   :widths: 22 6 10 52

   * - Port
     - Dir
     - Width
     - Timing and meaning
   * - ``clk_i``
     - in
     - 1
     - Clock, 500 MHz. Every flop of the block uses the rising edge. It is the
       die's always-on control clock, which neither the stretch nor the
       P-state ratio affects.
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low. See `Reset`_.
   * - ``psel_i``
     - in
     - 1
     - APB4 select.
   * - ``penable_i``
     - in
     - 1
     - APB4 enable, high in the access phase.
   * - ``pwrite_i``
     - in
     - 1
     - APB4 direction, 1 is a write.
   * - ``paddr_i``
     - in
     - 12
     - Byte address. Bits 1:0 are ignored.
   * - ``pwdata_i``
     - in
     - 32
     - Write data.
   * - ``pstrb_i``
     - in
     - 4
     - Write byte strobes, bit i for ``pwdata_i[8i+7:8i]``. Ignored on reads.
   * - ``pprot_i``
     - in
     - 3
     - Ignored.
   * - ``prdata_o``
     - out
     - 32
     - Read data, valid in the access cycle of a read, zero in every other
       cycle.
   * - ``pready_o``
     - out
     - 1
     - Low in reset and in the first cycle after reset, high from then on.
       Every transfer completes with zero wait states.
   * - ``pslverr_o``
     - out
     - 1
     - High in the access cycle of a refused transfer (see `Errors`_), low in
       every other cycle.
   * - ``ready_i``
     - in
     - 32 x 2
     - Operations that engine e has ready, 0 to 3, saturating, not counting
       the one it issues in the same cycle.
   * - ``grant_o``
     - out
     - 32
     - Grant. An engine granted in cycle t issues one operation in cycle t.
       Only engines enabled in ``ENGINE_EN`` are granted.
   * - ``issue_class_i``
     - in
     - 32 x 2
     - Class of the operation that engine e issues, valid in the cycle of its
       grant and ignored in every other cycle.
   * - ``sensor_code_i``
     - in
     - 16 x 7
     - One code per sensor in every cycle. A higher code means more timing
       margin.
   * - ``clk_stretch_o``
     - out
     - 1
     - Clock-stretch request, level, from a flop. The clock generator
       lengthens the core clock while it is high.
   * - ``tgt_valid_o``
     - out
     - 1
     - Voltage target valid. It stays high, with code and slew stable, until
       the target is taken at an edge where ``tgt_ready_i`` is high.
   * - ``tgt_ready_i``
     - in
     - 1
     - Voltage target ready, from the regulator link.
   * - ``tgt_code_o``
     - out
     - 12
     - Target voltage code, 0.25 mV per LSB, Harmattan-MPM's format.
   * - ``tgt_slew_o``
     - out
     - 3
     - Slew code, Harmattan-MPM's format, from ``PSTATE_CTRL.SLEW``.
   * - ``ratio_o``
     - out
     - 8
     - PLL ratio. It changes only with ``ratio_valid_o`` and holds its value
       between changes.
   * - ``ratio_valid_o``
     - out
     - 1
     - One-cycle pulse when a new ratio is sent.
   * - ``pll_lock_i``
     - in
     - 1
     - PLL lock, asynchronous, low while the PLL relocks. It passes a two-flop
       synchronizer (``hm_sync``), so a change is seen two edges later.
   * - ``irq_o``
     - out
     - 1
     - Interrupt, level, active high. See `Interrupt`_.

Port clocks
~~~~~~~~~~~

Every port group meets its far end on ``clk_i``, except the clock stretch,
which the clock generator may take on its own clock, and the PLL lock. The
clock stretch and the P-state ratio act only on the core clock of the engines'
execution pipelines, which no port of the block carries.

.. list-table::
   :header-rows: 1
   :widths: 18 30 40

   * - Group
     - Ports
     - Far end and its clock
   * - APB4
     - ``p*``
     - APB master, on ``clk_i``
   * - Engine issue
     - ``ready_i``, ``grant_o``, ``issue_class_i``
     - Issue stage of each engine, on ``clk_i`` (see `Engine issue`_)
   * - Droop sensors
     - ``sensor_code_i``
     - Output register of each sensor, on ``clk_i``
   * - Clock stretch
     - ``clk_stretch_o``
     - Clock generator of the engines' core clock (see `Core clock`_)
   * - Voltage target
     - ``tgt_*``
     - Near end of the regulator link, on ``clk_i``
   * - PLL ratio
     - ``ratio_o``, ``ratio_valid_o``
     - Control logic of the engines' PLL, on ``clk_i``
   * - PLL lock
     - ``pll_lock_i``
     - Engines' PLL, asynchronous, through ``hm_sync``
   * - Interrupt
     - ``irq_o``
     - Interrupt controller, level

Engine issue
~~~~~~~~~~~~

Each engine has an issue stage on ``clk_i`` in front of its execution
pipeline, which runs on the engine's core clock. The handshake runs between
the block and the issue stage only, so none of its signals crosses a clock:
the engine sees ``grant_o[e]`` in cycle t, issues in cycle t and reports the
class of that operation on ``issue_class_i[e]`` in cycle t. The grant document
gives when ``ready_i`` stops counting an issued operation, and how the unit
counts its own grants in flight. How many engines are granted, and which, is
set by the budget in force and the round-robin pointer (grant document). No
engine is ever granted more operations than it reported ready, and no engine
that is disabled in ``ENGINE_EN`` in cycle t is granted in cycle t.

The issued operation then passes a hand-over, the engine's own clock crossing,
into the execution pipeline. Rules 2 and 3, the grants in flight and the
energy estimate hold for the current that the rail sees only if every engine
meets the requirements below.

.. list-table:: Requirements on every engine
   :header-rows: 1
   :widths: 16 72

   * - Where
     - Requirement
   * - Issue stage
     - ``ready_i[e]`` and ``issue_class_i[e]`` come from the issue stage's
       flops on ``clk_i`` (``ready_i[e]`` also through the path from
       ``grant_o[e]`` below), and ``grant_o[e]`` is taken at the ``clk_i``
       edge that ends its cycle. No synchronizer is placed on any of the
       three.
   * - Issue stage
     - A grant in cycle t issues exactly one operation, the one whose class
       is on ``issue_class_i[e]`` in cycle t, except in the cycles after a
       reset that the reset row below gives. No operation issues without a
       grant.
   * - Issue stage
     - ``ready_i[e]`` in cycle t leaves out the operation issued in t. This
       is a path from ``grant_o[e]`` to ``ready_i[e]`` through the engine
       within one cycle. The block drives ``grant_o`` at its pin at most
       480 ps after the ``clk_i`` edge and takes ``ready_i`` at its pin up to
       1500 ps after it, so the engine's share is 1020 ps from the
       ``grant_o[e]`` pin to the ``ready_i[e]`` pin. Wires and the skew of
       ``clk_i`` between the block and the issue stage count against it.
   * - Issue stage
     - ``ready_i[e]`` counts an operation only while the hand-over has a free
       entry for it after the issue of that cycle. A granted operation
       therefore always enters the hand-over at the edge that ends its grant
       cycle, and the issue stage never holds it back.
   * - Issue stage
     - ``ready_i[e]`` in cycle t+1 is at least ``ready_i[e]`` in cycle t less
       the operation issued in t+1, unless a reset of the engine asserts in t+1. An
       engine never withdraws or flushes an operation that it has reported
       ready.
   * - Issue stage
     - From the assertion of a reset of the issue stage or of the execution
       side, ``ready_i[e]`` is 0. With a the first cycle in which it is 0,
       a grant in any cycle from the assertion to a+2 issues nothing,
       whatever the length of the reset. Those grants were decided from
       ready counts of before the reset. The energy estimate still weighs
       the class on ``issue_class_i[e]`` in their cycles, so it errs high by
       at most three operations of the engine per reset.
   * - Issue stage
     - After a reset of the execution side alone, ``ready_i[e]`` stays 0
       until the free entries of the hand-over seen on ``clk_i`` are right
       again.
   * - Hand-over
     - Operations enter the execution pipeline in issue order, at most one
       per ``clk_i`` period, however fast the core clock runs. The engine
       states the depth H of its hand-over.
   * - Hand-over and execution
     - An operation issued in cycle t draws all of its current in cycles t to
       t+W. The engine states W in cycles of ``clk_i``, and W must be at most
       64. It must hold with H operations ahead in the hand-over, at the
       slowest core clock the engine is run at: the lowest ratio of the
       P-state table, stretched, and every frequency of a relock. The core
       clock must therefore keep running through a stretch and a relock,
       because work held by a stopped clock draws its current all at once
       when the clock returns, whatever the grants.
   * - Execution
     - With its work in flight fixed, an engine's current rises at most in
       proportion to its core frequency. At a steady core clock an engine
       draws at most one operation per cycle.
   * - Execution
     - Power that follows the core clock rather than the operations (clock
       tree, idle pipeline stages) must be covered by the static term of the
       energy estimate (power document, section Clocks of the estimate).

Under these requirements a grant in cycle t puts the charge of exactly one
operation on the rail, within cycles t to t+W. The charge is set by the class
and the rail voltage, so the stretch and the ratio never add to it. They do
set how fast the work in flight draws it. A faster core clock raises the
current of every operation in flight and starts the operations waiting in the
hand-overs sooner, which is why its rise is bounded (see `Core clock`_). The
grant document states what rules 2 and 3 then give at the rail.

Core clock
~~~~~~~~~~

The clock generator and the engines' PLL make the core clock of the
execution pipelines. No port of the block carries it, but the rail forms of
rules 2 and 3, rule 5 at the engines and the droop response at the die hold
only if it meets these requirements. Here f is the core frequency, and a rise
"in 64 cycles" applies to any 64 consecutive cycles of ``clk_i``.

.. list-table::
   :header-rows: 1
   :widths: 24 64

   * - Event
     - Requirement
   * - Stretch start
     - Every core period that starts 2000 ps or more after the ``clk_i``
       edge at which ``clk_stretch_o`` rises is lengthened.
   * - Stretch end, step up of the ratio, switch-over at lock
     - f rises by at most 1/33 of its value in 64 cycles, so that
       f(c+64) <= 34/33 x f(c). The core clock of a stretch that doubled
       the period thus takes at least 1,486 cycles (3.0 us) to return after
       ``clk_stretch_o`` falls, and a ratio step from 500 MHz to 1 GHz
       takes as long.
   * - Relock
     - From a ``ratio_valid_o`` pulse until the P-state unit accepts the
       lock after it, the core clock keeps running, f stays between the
       frequencies of the old and the new ratio, and the row above applies.
   * - Stretch start, step down of the ratio
     - f may fall at any rate.

The figure of 1/33 comes from the ramp. With the work in flight fixed, the
engines' current rises at most in proportion to f. An engine draws at most
one operation per cycle at a steady clock, and its work in flight was issued
at most W <= 64 cycles before, while f rose by at most 1/33. The 32 engines'
work in flight therefore draws at most 32 x 34/33 operations per cycle, and
a rise of f by 1/33 in 64 cycles adds at most 32 x 34/33 x 1/33 = 0.999
operations per cycle to it. That is one ramp step at the reset
``RAMP.STEP`` of 16. The clock is sized for the smallest step that software
programs. For a step S (in 1/16 operation per cycle) the fraction is
S / (512 + S), for example 1/65 at a step of 8.

The droop sensors and the clock generator also add to the droop response at
the die. A code is in the sensor's output register at most one cycle of
``clk_i`` after its measurement ends (droop document). With rule 1 and the
stretch start above, every core period that starts 6 ns (three cycles) or
more after the end of a measurement below the emergency threshold is
lengthened.

Droop sensors and clock stretch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A code is sampled at every edge of ``clk_i``, from the sensor's own output
register on that clock. A sample below ``DROOP_THRESH.EMERGENCY`` on
any valid sensor in cycle t raises ``clk_stretch_o`` in cycle t+1. A sample
below ``DROOP_THRESH.WARNING`` (or below the emergency threshold, or a
fail-safe) caps the grants from cycle t+3 at the latest. The droop document
gives the calibration, the valid range, the fault rule, the hold and the
release, and what a sensor code must measure.

``clk_stretch_o`` is a level from a flop, free of glitches, so the clock
generator may take it on its own clock. Rule 1 counts to the pin, and
`Core clock`_ gives how soon the generator must act on it and how slowly the
core clock returns when it falls.

Voltage target and PLL ratio
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The target port is Harmattan-MPM's valid/ready port seen from the master
side, with its near end on ``clk_i``. The P-state unit sends one target at a
time and holds it until taken. ``ratio_o`` is taken by the PLL's control logic
on ``clk_i`` at the edge that ends the cycle of ``ratio_valid_o``, after which
the block waits for ``pll_lock_i``. The ratio sets the engines' core clock
only. The order of targets and ratios in a transition, the settle time and the
timeouts are in the power document.

Reset
-----

There is one clock domain and one reset. ``rst_ni`` asserts the internal reset
at once, without a clock. Its deassertion passes two flops of the reset
synchronizer (``hm_reset_sync``), so the internal reset ends at the second
rising edge of ``clk_i`` after ``rst_ni`` rises (one edge more or less if
``rst_ni`` rises within the recovery window of that edge). "The first cycle
after reset" is the cycle that starts at that edge.

.. list-table::
   :header-rows: 1
   :widths: 28 30 30

   * - Output
     - In reset
     - First cycle after reset
   * - ``grant_o``
     - 0
     - As the grant document gives, from a ramp cap of 0
   * - ``clk_stretch_o``
     - 0
     - 0
   * - ``tgt_valid_o``, ``tgt_code_o``, ``tgt_slew_o``
     - 0
     - 0, and 0 until ``CTRL.PSTATE_EN`` is set
   * - ``ratio_valid_o``, ``ratio_o``
     - 0
     - 0, and 0 until ``CTRL.PSTATE_EN`` is set
   * - ``prdata_o``, ``pslverr_o``
     - 0
     - 0
   * - ``pready_o``
     - 0
     - 0, high from the second cycle
   * - ``irq_o``
     - 0
     - 0

No port accepts a transfer while the logic behind it is in reset.
``pready_o`` is low, no engine is granted (so ``issue_class_i`` is ignored),
``sensor_code_i`` and ``tgt_ready_i`` are not registered, ``tgt_valid_o`` and
``ratio_valid_o`` are low, and the lock synchronizer is held at zero.

An APB transfer whose setup cycle is the first cycle after reset completes in
the second cycle with zero wait states. An access phase that is already under
way when reset ends sees ``pready_o`` low in the first cycle after reset and
completes in the second. Every register holds its reset value, every interrupt
status bit is zero, no apply is pending and the units' counters are zero. The
first cycle after reset is cycle 0 of the first block, so ``block_start`` is
high in it (power document, section on the block counter).

A reset of this block alone leaves the regulator and the PLL where they were.
Their far ends, and the engines' issue stages, stay out of reset and take
the outputs on ``clk_i`` with no synchronizer. For such a reset ``rst_ni``
must therefore fall from a flop on ``clk_i``, and the integration timing must
close the path from that flop through the block's reset tree and output
flops to every far end within the cycle, as for data. Every output then
takes its reset value in the cycle that starts at the edge where the flop
falls. At that edge each far end samples the outputs of the cycle before,
whole, and at the next edge it samples the reset values of the table above,
whole. A target or a ratio is thus taken complete or not at all, and a grant
is seen for whole cycles only. An asynchronous ``rst_ni`` is allowed only
where every far end is in reset with the block.

``CTRL.PSTATE_EN`` is clear after reset, and once software sets it the P-state
unit runs its entry sequence before any policy step (power document).

APB4 slave
----------

Every register is 32 bits wide at a word address in a 4 KB window. A transfer
has a setup cycle (``psel_i`` high, ``penable_i`` low) and an access cycle
(both high), and ``pready_o`` is high in every access cycle out of reset.
Transfers can follow each other back to back, with the next setup cycle right
after an access cycle.

- A read returns the register's value in the access cycle. An event or update
  in that same cycle is not included. A telemetry register shows what its unit
  drives on its status port in the access cycle.
- A write takes effect at the edge that ends the access cycle. The register
  reads back the new value from the next cycle. The unit configuration it
  drives changes in that cycle too, unless the register is shadowed.
- ``pstrb_i`` is honoured on every writable register. A byte whose strobe is
  low keeps its bits, and on a write-one-to-clear or write-only register its
  ones have no effect.
- Bits not listed in a register read as zero and ignore writes. A written
  field value above its maximum is clamped as the field table says, and it
  reads back clamped.

Errors
~~~~~~

``pslverr_o`` is raised, and the transfer changes nothing, in these cases:

- a read or write of an unmapped address (a read returns zero),
- a write to a read-only register (``ID``, ``STATUS`` and the telemetry and
  counter registers from 0x100 up).

Reads never fail on a mapped address. A read of a write-only register returns
zero. A refused write to ``MIN_HOLDk`` does not clear it.

Read path
~~~~~~~~~

The address is decoded in the setup cycle into a registered one-hot select.
In the access cycle the select drives an AND-OR multiplexer of the register
words, and ``prdata_o`` is its output gated by a registered read flag. The
error flag is registered the same way. The decode is kept out of the access
cycle so that neither the 12-bit compare nor the input delay of ``paddr_i`` is
in series with the multiplexer at 500 MHz.

Shadow registers and apply
--------------------------

The registers marked "shadow" in the map are those of the ramp, the energy
estimate, the power limit and the P-state policy and table. Software writes
the shadow and reads the shadow back. The set in force is what the units use.
Every other writable register is in force from the cycle after its access
cycle, thresholds and the droop cap among them, so that software can tighten
the droop response without waiting for a block.

The block counter of ``hm_dpc_energy`` gives ``block_start``, high in cycle 0
of every 256-cycle block. An apply runs as follows.

#. **Pending.** A write of 1 to ``APPLY`` whose access cycle is a sets the
   request at the edge that ends a. ``STATUS.APPLY_PENDING`` reads 1 from
   a+1.
#. **Copied.** At the edge that ends the first ``block_start`` cycle b in
   which the request is set (so b is a+1 or later), every shadow is copied
   into the set in force. The units see the new values from cycle b+1, which
   is cycle 1 of the block. ``STATUS.APPLY_PENDING`` reads 0 and
   ``IRQ_STS.APPLY_DONE`` reads 1 from b+1.

The copy takes the shadows as they stand in cycle b, that is every shadow
write whose access cycle is b-1 or earlier. A shadow write whose access cycle
is b lands in the shadow after the copy and waits for the next apply. A write
of 1 to ``APPLY`` while a request is pending changes nothing, except in the
copy cycle b itself, where it leaves a new request pending for the next block.

The set in force resets to the reset values of the shadows, so the grant unit
runs with a safe ramp from the first cycle after reset.

Interrupt
---------

Each interrupt source has a sticky status bit in ``IRQ_STS`` and an enable bit
in ``IRQ_EN``. A status bit is set in the cycle after its event and stays set
until software writes 1 to it. ``irq_o`` is registered and is the OR of the
status bits whose enable is set. It rises in the second cycle after the event
(one cycle after the status bit), and falls in the second cycle after the
access cycle of the clear, or of the ``IRQ_EN`` write that disables the last
set bit. Every event is a one-cycle pulse from its unit.

.. list-table::
   :header-rows: 1
   :widths: 6 18 58

   * - Bit
     - Name
     - Event
   * - 0
     - ``EMERGENCY``
     - The clock stretch rises (droop document).
   * - 1
     - ``WARNING``
     - The droop cap rises, whatever raised it (droop document).
   * - 2
     - ``FAIL_SAFE``
     - The droop response sees the fail-safe flag rise (droop document).
   * - 3
     - ``SENSOR_FAULT``
     - A sensor is marked faulty (droop document).
   * - 4
     - ``PSTATE_DONE``
     - A P-state transition, or the entry sequence, completes (power
       document).
   * - 5
     - ``PSTATE_ERROR``
     - A P-state transition stops on a timeout (power document).
   * - 6
     - ``APPLY_DONE``
     - The shadows are copied. The status bit is set in cycle 1 of the block.

Counters, clears and telemetry
------------------------------

The event counters live in their units. ``CNT_STRETCH`` counts the cycles in
which ``clk_stretch_o`` is high and is 32 bits wide. Every other counter is 16
bits wide and counts its event pulses. Each counter saturates at its maximum
and runs whatever the enables. The droop document and the power document give
the events.

A clear is a one-cycle strobe from ``hm_dpc_regs`` to a unit.

.. list-table::
   :header-rows: 1
   :widths: 22 18 48

   * - Access
     - Strobe
     - Cycle of the strobe and outcome
   * - Write of 1 to a ``CNT_CLEAR`` bit
     - ``counter_clear``
     - The cycle after the access cycle, a+1. The counter reads 0 from cycle
       a+2, or 1 when its event is in cycle a+1.
   * - Write of 1 to a ``SENSOR_FAULT`` bit
     - ``sensor_fault_clear``
     - Cycle a+1. The sensor's faulty flag is clear from a+2, unless the
       droop document's fault rule marks it again in a+1.
   * - Write of 1 to ``PSTATE_CTRL.ERROR_CLEAR``
     - ``pstate_error_clear``
     - Cycle a+1. The P-state unit leaves its error state once no target is
       pending (power document, section Timeouts and the error), so
       ``STATUS.PSTATE_ERROR`` reads 0 from a+2 at the earliest. A clear
       outside the error state is ignored.
   * - Read of ``MIN_HOLDk``
     - ``min_hold_clear``
     - The access cycle a, for the four sensors of that word. The read
       returns every sample up to cycle a-2, and each hold restarts from the
       sample of cycle a-1, so no sample is lost or counted twice between
       two reads (droop document, section Minimum hold).

The minimum over valid sensors, the minimum-hold values and the faulty flags
come from ``hm_dpc_sense``. The averages, block energy, budgets and throttle
level come from the power units, and the budget in force, the ramp cap and the
allowance from ``hm_dpc_grant``. Their reset values are those of their units,
which the unit documents give. Every such value that is not listed in the
field tables below resets to zero.

Register map
------------

Access types: RW read-write, RO read-only, W1C read, write one to clear, WO
write-only (reads zero), RC read-only, cleared by a read. "Shadow" marks a
register whose write takes effect at the next apply, and "at once" a register
in force from the cycle after its access cycle.

.. list-table::
   :header-rows: 1
   :widths: 14 24 8 10 14

   * - Offset
     - Name
     - Access
     - In force
     - Reset
   * - 0x000
     - ``ID``
     - RO
     -
     - 0x44500001
   * - 0x004
     - ``CTRL``
     - RW
     - at once
     - 0x00000001
   * - 0x008
     - ``APPLY``
     - WO
     -
     - 0x00000000
   * - 0x00C
     - ``STATUS``
     - RO
     -
     - 0x00000000
   * - 0x010
     - ``IRQ_STS``
     - W1C
     -
     - 0x00000000
   * - 0x014
     - ``IRQ_EN``
     - RW
     - at once
     - 0x00000000
   * - 0x018
     - ``CNT_CLEAR``
     - WO
     -
     - 0x00000000
   * - 0x020
     - ``SENSE_RANGE``
     - RW
     - at once
     - 0x00007F00
   * - 0x024
     - ``SENSE_MASK``
     - RW
     - at once
     - 0x00000000
   * - 0x028
     - ``SENSOR_FAULT``
     - W1C
     -
     - 0x00000000
   * - 0x030
     - ``DROOP_THRESH``
     - RW
     - at once
     - 0x00000000
   * - 0x034
     - ``DROOP_TIME``
     - RW
     - at once
     - 0x10101010
   * - 0x038
     - ``DROOP_CAP``
     - RW
     - at once
     - 0x00000040
   * - 0x040 + 4k
     - ``SENSOR_OFFSET0`` to ``SENSOR_OFFSET3``
     - RW
     - at once
     - 0x00000000
   * - 0x060
     - ``ENGINE_EN``
     - RW
     - at once
     - 0xFFFFFFFF
   * - 0x064
     - ``RAMP``
     - RW
     - shadow
     - 0x00200010
   * - 0x068
     - ``RAMP_FALL``
     - RW
     - shadow
     - 0x00000040
   * - 0x070
     - ``WEIGHT``
     - RW
     - shadow
     - 0x00000000
   * - 0x074
     - ``STATIC``
     - RW
     - shadow
     - 0x00000000
   * - 0x078
     - ``SHIFT``
     - RW
     - shadow
     - 0x000A0602
   * - 0x080 + 4w
     - ``LIMIT0`` to ``LIMIT2``
     - RW
     - shadow
     - 0x00FFFFFF
   * - 0x090 + 4w
     - ``PI0`` to ``PI2``
     - RW
     - shadow
     - 0x00000000
   * - 0x0A0
     - ``BUDGET_MAX``
     - RW
     - shadow
     - 0x00000200
   * - 0x0A4
     - ``MARGIN``
     - RW
     - shadow
     - 0x00000000
   * - 0x0B0
     - ``PSTATE_CTRL``
     - RW
     - at once
     - 0x00000000
   * - 0x0B4
     - ``PSTATE_POLICY``
     - RW
     - shadow
     - 0x00FF0808
   * - 0x0B8
     - ``PSTATE_TIMEOUT``
     - RW
     - shadow
     - 0xFFFFFFFF
   * - 0x0C0 + 4p
     - ``PSTATE_TABLE0`` to ``PSTATE_TABLE7``
     - RW
     - shadow
     - 0x10000000
   * - 0x100
     - ``MIN_CODE``
     - RO
     -
     - 0x0000007F
   * - 0x104 + 4k
     - ``MIN_HOLD0`` to ``MIN_HOLD3``
     - RC
     -
     - 0x7F7F7F7F
   * - 0x120 + 4w
     - ``AVERAGE0`` to ``AVERAGE2``
     - RO
     -
     - 0x00000000
   * - 0x12C
     - ``BLOCK_ENERGY``
     - RO
     -
     - 0x00000000
   * - 0x130
     - ``BUDGET``
     - RO
     -
     - 0x00000000
   * - 0x134
     - ``RAMP_CAP``
     - RO
     -
     - 0x00000000
   * - 0x138
     - ``PI_OUT01``
     - RO
     -
     - 0x02000200
   * - 0x13C
     - ``PI_OUT2``
     - RO
     -
     - 0x00000200
   * - 0x140
     - ``THROTTLE``
     - RO
     -
     - 0x00000000
   * - 0x144
     - ``PSTATE``
     - RO
     -
     - 0x01000000
   * - 0x148
     - ``POWER_BUDGET``
     - RO
     -
     - 0x00000200
   * - 0x180 + 4i
     - ``CNT_EMERGENCY`` to ``CNT_TIMEOUT``
     - RO
     -
     - 0x00000000

Every other address in the window is unmapped. Indices: k is a group of four
sensors (0 to 3), w a window (0 fast, 1 medium, 2 slow), p a P-state table
entry (0 to 7) and i a counter (see `Counters`_). "unit" marks a register
whose reset value is what its unit shows in reset. The power budgets and loop
outputs reset to 512, and ``PSTATE.SCALE`` reads 256 in reset.

Control and status
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 8 18 8 50

   * - Register
     - Bits
     - Field
     - Reset
     - Meaning
   * - ``ID``
     - 31:16
     - ``BLOCK``
     - 0x4450
     - Block code, "DP" in ASCII.
   * - ``ID``
     - 15:8
     - ``MAJOR``
     - 0x00
     - Major revision. This document describes revision 0.1, the first
       revision, which has not been released.
   * - ``ID``
     - 7:0
     - ``MINOR``
     - 0x01
     - Minor revision.
   * - ``CTRL``
     - 0
     - ``DROOP_EN``
     - 1
     - Droop response enable. Set from reset, so the fail-safe cap acts
       before software has run.
   * - ``CTRL``
     - 1
     - ``LIMIT_EN``
     - 0
     - Power limit enable (power document).
   * - ``CTRL``
     - 2
     - ``PSTATE_EN``
     - 0
     - P-state unit enable. The entry sequence starts when it is first set
       after reset (power document).
   * - ``APPLY``
     - 0
     - ``APPLY``
     - 0
     - Writing 1 requests a copy of the shadows at the next block start.
   * - ``STATUS``
     - 0
     - ``APPLY_PENDING``
     - 0
     - An apply is requested and not yet copied.
   * - ``STATUS``
     - 1
     - ``FAIL_SAFE``
     - 0
     - Every sensor is masked or faulty (``hm_dpc_sense`` forms it whatever
       ``CTRL.DROOP_EN``).
   * - ``STATUS``
     - 2
     - ``STRETCH``
     - 0
     - ``clk_stretch_o`` is high.
   * - ``STATUS``
     - 3
     - ``CAP``
     - 0
     - The droop cap is applied.
   * - ``STATUS``
     - 4
     - ``PSTATE_BUSY``
     - 0
     - A P-state transition or the entry sequence runs.
   * - ``STATUS``
     - 5
     - ``PSTATE_ERROR``
     - 0
     - A transition stopped on a timeout. Transitions are blocked until
       ``PSTATE_CTRL.ERROR_CLEAR`` is written.
   * - ``STATUS``
     - 6
     - ``ENTRY_DONE``
     - 0
     - The entry sequence has completed and entry 0 is in force.
   * - ``IRQ_STS``
     - 6:0
     - ``STS``
     - 0
     - Interrupt status, bits as in `Interrupt`_.
   * - ``IRQ_EN``
     - 6:0
     - ``EN``
     - 0
     - Interrupt enables.
   * - ``CNT_CLEAR``
     - 6:0
     - ``CLEAR``
     - 0
     - Writing 1 clears a counter, bit i for counter i.

Sensors and droop
~~~~~~~~~~~~~~~~~

All of these are in force at once. Codes are 7-bit sensor codes after the
offset (droop document).

.. list-table::
   :header-rows: 1
   :widths: 16 8 18 8 50

   * - Register
     - Bits
     - Field
     - Reset
     - Meaning
   * - ``SENSE_RANGE``
     - 6:0
     - ``LOW``
     - 0
     - Lowest valid code.
   * - ``SENSE_RANGE``
     - 14:8
     - ``HIGH``
     - 127
     - Highest valid code.
   * - ``SENSE_MASK``
     - 15:0
     - ``MASK``
     - 0
     - Bit s set leaves sensor s out.
   * - ``SENSOR_FAULT``
     - 15:0
     - ``FAULTY``
     - 0
     - Faulty sensors, sticky in ``hm_dpc_sense``. Writing 1 to bit s clears
       the flag of sensor s (see `Counters, clears and telemetry`_).
   * - ``DROOP_THRESH``
     - 6:0
     - ``EMERGENCY``
     - 0
     - Emergency threshold. A valid code below it is an emergency sample, so
       0 never fires.
   * - ``DROOP_THRESH``
     - 14:8
     - ``WARNING``
     - 0
     - Warning threshold, likewise.
   * - ``DROOP_THRESH``
     - 22:16
     - ``EMERGENCY_RELEASE``
     - 0
     - The stretch may end once the minimum code stays above this for
       ``STRETCH_RELEASE`` cycles.
   * - ``DROOP_THRESH``
     - 30:24
     - ``WARNING_RELEASE``
     - 0
     - The cap may end once the minimum code stays above this for
       ``CAP_RELEASE`` cycles.
   * - ``DROOP_TIME``
     - 7:0
     - ``STRETCH_HOLD``
     - 16
     - Minimum stretch in cycles.
   * - ``DROOP_TIME``
     - 15:8
     - ``STRETCH_RELEASE``
     - 16
     - Release count of the stretch in cycles.
   * - ``DROOP_TIME``
     - 23:16
     - ``CAP_HOLD``
     - 16
     - Minimum droop cap in cycles.
   * - ``DROOP_TIME``
     - 31:24
     - ``CAP_RELEASE``
     - 16
     - Release count of the droop cap in cycles.
   * - ``DROOP_CAP``
     - 9:0
     - ``CAP``
     - 64
     - Grant budget while the droop cap is applied, in 1/16 operation per
       cycle. A value above 512 is written as 512.
   * - ``SENSOR_OFFSETk``
     - 8j+7:8j
     - ``OFFSET``
     - 0
     - Signed offset of sensor 4k+j, added to its code with saturation.

Issue grant
~~~~~~~~~~~

Budgets and caps are in 1/16 operation per cycle, from 0 to 512 (32
operations). The ramp cap carries 6 more fraction bits (grant document).

.. list-table::
   :header-rows: 1
   :widths: 16 8 18 8 50

   * - Register
     - Bits
     - Field
     - Reset
     - Meaning
   * - ``ENGINE_EN``
     - 31:0
     - ``EN``
     - all 1
     - Bit e enables engine e. In force at once.
   * - ``RAMP``
     - 9:0
     - ``STEP``
     - 16
     - Largest rise of the ramp cap in 64 cycles. A value above 512 is
       written as 512.
   * - ``RAMP``
     - 25:16
     - ``HEADROOM``
     - 32
     - Headroom above the granted rate toward which the ramp cap falls.
       A value above 512 is written as 512. Below 16, activity can stay near
       idle after an idle spell (see the grant notes, Ramp cap).
   * - ``RAMP_FALL``
     - 15:0
     - ``FALL``
     - 64
     - Fall of the ramp cap per cycle, in the ramp cap's format (1/1024
       operation per cycle).

Energy and power limit
~~~~~~~~~~~~~~~~~~~~~~

All of these are shadowed. Energies are in the units of the class weights
(power document).

.. list-table::
   :header-rows: 1
   :widths: 16 8 18 8 50

   * - Register
     - Bits
     - Field
     - Reset
     - Meaning
   * - ``WEIGHT``
     - 8c+7:8c
     - ``WEIGHT``
     - 0
     - Energy of one operation of class c.
   * - ``STATIC``
     - 11:0
     - ``STATIC``
     - 0
     - Static energy per cycle.
   * - ``SHIFT``
     - 4:0
     - ``FAST``
     - 2
     - Shift of the fast window average, in blocks. A value above 24 is
       written as 24.
   * - ``SHIFT``
     - 12:8
     - ``MEDIUM``
     - 6
     - Shift of the medium window, likewise.
   * - ``SHIFT``
     - 20:16
     - ``SLOW``
     - 10
     - Shift of the slow window, likewise.
   * - ``LIMITw``
     - 23:0
     - ``LIMIT``
     - all 1
     - Energy limit per block of window w, in the format of ``AVERAGEw``.
   * - ``PIw``
     - 15:0
     - ``KP``
     - 0
     - Proportional gain of window w (power document gives the format).
   * - ``PIw``
     - 31:16
     - ``KI``
     - 0
     - Integral gain of window w.
   * - ``BUDGET_MAX``
     - 9:0
     - ``MAX``
     - 512
     - Software maximum of the power budget. A value above 512 is written as
       512.
   * - ``MARGIN``
     - 9:0
     - ``WINDUP``
     - 0
     - Anti-windup margin over the selected window's output. A value above
       512 is written as 512.
   * - ``MARGIN``
     - 25:16
     - ``UP``
     - 0
     - Margin of the power budget over the requested activity that counts
       toward a step up. A value above 512 is written as 512.

P-state
~~~~~~~

``PSTATE_CTRL`` is in force at once, the others are shadowed.

.. list-table::
   :header-rows: 1
   :widths: 16 8 18 8 50

   * - Register
     - Bits
     - Field
     - Reset
     - Meaning
   * - ``PSTATE_CTRL``
     - 2:0
     - ``MAX``
     - 0
     - Highest allowed table entry.
   * - ``PSTATE_CTRL``
     - 6:4
     - ``SLEW``
     - 0
     - Slew code sent with every target.
   * - ``PSTATE_CTRL``
     - 31
     - ``ERROR_CLEAR``
     - 0
     - Writing 1 clears the P-state error. Reads zero.
   * - ``PSTATE_POLICY``
     - 7:0
     - ``DOWN``
     - 8
     - Blocks of throttling before a step down.
   * - ``PSTATE_POLICY``
     - 15:8
     - ``UP``
     - 8
     - Blocks of headroom before a step up.
   * - ``PSTATE_POLICY``
     - 23:16
     - ``SETTLE``
     - 255
     - Settle cycles per target code of voltage change. The reset value
       covers the slowest slew code.
   * - ``PSTATE_TIMEOUT``
     - 15:0
     - ``READY``
     - 65535
     - Cycles to wait for ``tgt_ready_i``.
   * - ``PSTATE_TIMEOUT``
     - 31:16
     - ``LOCK``
     - 65535
     - Cycles to wait for ``pll_lock_i``.
   * - ``PSTATE_TABLEp``
     - 11:0
     - ``VCODE``
     - 0
     - Voltage target code of entry p. Entry 0 is the lowest.
   * - ``PSTATE_TABLEp``
     - 19:12
     - ``RATIO``
     - 0
     - PLL ratio of entry p.
   * - ``PSTATE_TABLEp``
     - 29:20
     - ``SCALE``
     - 256
     - Energy scale of entry p, 8 fraction bits (256 is unity).

Software must keep the table monotone, so that voltage codes and ratios never
decrease from one entry to the next. The block does not check it. The P-state
unit latches the entries it uses at the start of every transition (power
document, section Table, interfaces and system assumptions).

Telemetry
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 8 18 58

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``MIN_CODE``
     - 6:0
     - ``CODE``
     - Minimum calibrated code over the valid sensors, from the minimum tree
       three cycles after the samples. 127 when none was valid.
   * - ``MIN_CODE``
     - 8
     - ``VALID``
     - ``CODE`` is valid, at least one sensor was valid.
   * - ``MIN_HOLDk``
     - 8j+6:8j
     - ``HOLD``
     - Lowest valid calibrated code of sensor 4k+j since the last read of
       this register, 127 when none was seen. A read clears the four holds
       of the word.
   * - ``AVERAGEw``
     - 23:0
     - ``AVERAGE``
     - Average block energy of window w.
   * - ``BLOCK_ENERGY``
     - 23:0
     - ``ENERGY``
     - Scaled energy of the last block.
   * - ``BUDGET``
     - 9:0
     - ``BUDGET``
     - Budget in force at the grant unit in the cycle before.
   * - ``BUDGET``
     - 21:16
     - ``ALLOWANCE``
     - Allowance formed in the cycle before, in operations, which bounds the
       grants of the next cycle (grant document, section Demand and
       telemetry).
   * - ``RAMP_CAP``
     - 15:0
     - ``CAP``
     - Ramp cap, 10 integer bits of budget and 6 fraction bits.
   * - ``PI_OUT01``
     - 9:0
     - ``FAST``
     - Budget from the fast window's loop.
   * - ``PI_OUT01``
     - 25:16
     - ``MEDIUM``
     - Budget from the medium window's loop.
   * - ``PI_OUT2``
     - 9:0
     - ``SLOW``
     - Budget from the slow window's loop.
   * - ``THROTTLE``
     - 7:0
     - ``LEVEL``
     - Throttle level (power document).
   * - ``THROTTLE``
     - 9:8
     - ``SELECTED``
     - Window whose output sets the power budget (0 fast, 1 medium, 2 slow).
   * - ``THROTTLE``
     - 25:16
     - ``REQUESTED``
     - Requested activity, as a budget.
   * - ``PSTATE``
     - 2:0
     - ``IN_FORCE``
     - P-state entry in force.
   * - ``PSTATE``
     - 6:4
     - ``TARGET``
     - Entry of the transition under way, or the entry in force.
   * - ``PSTATE``
     - 8
     - ``BUSY``
     - As ``STATUS.PSTATE_BUSY``.
   * - ``PSTATE``
     - 9
     - ``ERROR``
     - As ``STATUS.PSTATE_ERROR``.
   * - ``PSTATE``
     - 10
     - ``ENTRY_DONE``
     - As ``STATUS.ENTRY_DONE``.
   * - ``PSTATE``
     - 25:16
     - ``SCALE``
     - Energy scale in use by the energy estimate.
   * - ``POWER_BUDGET``
     - 9:0
     - ``BUDGET``
     - Power budget from ``hm_dpc_limit``, the minimum of the three loop
       outputs and ``BUDGET_MAX``.

Counters
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 12 20 10 44

   * - i
     - Offset
     - Register
     - Bits
     - Counts
   * - 0
     - 0x180
     - ``CNT_EMERGENCY``
     - 15:0
     - Clock stretches raised.
   * - 1
     - 0x184
     - ``CNT_WARNING``
     - 15:0
     - Droop caps raised.
   * - 2
     - 0x188
     - ``CNT_FAIL_SAFE``
     - 15:0
     - Rises of the fail-safe flag seen by the droop response.
   * - 3
     - 0x18C
     - ``CNT_STRETCH``
     - 31:0
     - Cycles with ``clk_stretch_o`` high.
   * - 4
     - 0x190
     - ``CNT_PSTATE_UP``
     - 15:0
     - P-state steps up completed.
   * - 5
     - 0x194
     - ``CNT_PSTATE_DOWN``
     - 15:0
     - P-state steps down completed.
   * - 6
     - 0x198
     - ``CNT_TIMEOUT``
     - 15:0
     - P-state timeouts.

The droop document and the power document define each event exactly.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 48

   * - Case
     - Outcome
   * - Shadow write whose access cycle is a ``block_start`` cycle, with an
       apply pending
     - The copy takes the shadow as it was, and the write lands in the
       shadow after the copy. It waits for the next apply.
   * - Shadow write in the cycle before a ``block_start``, with an apply
       pending
     - The write is in the shadow at the copy, so it is in force from cycle
       1 of the block.
   * - ``APPLY`` write whose access cycle is a ``block_start`` cycle, with no
       apply pending
     - No copy in this block. The request is pending and is copied at the
       next block start, 256 cycles later.
   * - ``APPLY`` write whose access cycle is a ``block_start`` cycle, with an
       apply pending
     - The pending apply is copied, and a new request stays pending for the
       next block start.
   * - ``APPLY`` write while an apply is pending, in any other cycle
     - Nothing changes.
   * - Interrupt event in the access cycle of its write-one-to-clear
     - The event wins and the status bit stays set.
   * - ``IRQ_EN`` write and a new event in the same cycle
     - The status bit is set regardless of the enable, and ``irq_o`` follows
       both changes two cycles later.
   * - Counter clear strobe in a cycle with an increment
     - The counter becomes 1.
   * - Counter at its maximum with an increment
     - It stays at its maximum.
   * - Counter read whose access cycle has an increment
     - The value before the increment is returned, and the counter
       increments.
   * - ``MIN_HOLDk`` read and a new lower sample in the cycle before the
       access cycle
     - The read returns the hold without that sample, and the hold restarts
       from it.
   * - ``SENSOR_FAULT`` clear strobe and the fault rule in the same cycle
     - As the droop document gives for the sensor's fault run.
   * - ``PSTATE_CTRL.ERROR_CLEAR`` strobe in the cycle of a timeout
     - The unit is not yet in its error state, so the clear is ignored and
       the error stays (power document).
   * - Write to ``DROOP_THRESH``, ``DROOP_CAP`` or ``DROOP_TIME`` while a
       droop is handled
     - In force from the next cycle. The droop document gives how a running
       hold or release count takes the change.
   * - ``ENGINE_EN`` write that disables an engine with grants in flight
     - The engine is not granted from the cycle after the access cycle.
   * - ``PSTATE_CTRL.MAX`` lowered below the entry in force, or during a
       step up
     - In force from the next cycle. The power document gives the step down
       that follows.
   * - Write to a read-only register or an unmapped address
     - ``PSLVERR``, nothing changes.
   * - Read of an unmapped address
     - ``PSLVERR``, ``prdata_o`` is zero.

Small build
-----------

With ``HM_DPC_SMALL`` defined the block has 4 engines in 2 groups and 2
sensors, for the formal proofs. The map keeps every address. Fields of
engines and sensors that the build does not have read as zero and ignore
writes. Budget fields keep their positions, their maximum becomes 64 (4
operations), and a larger written value is clamped to it. Energy fields lose
their top bit (23 bits).
