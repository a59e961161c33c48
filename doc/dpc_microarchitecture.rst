Harmattan-DPC microarchitecture
===============================

Harmattan-DPC is one synchronous block, ``hm_dpc_top``, on the accelerator
die. It runs on one clock, ``clk_i``, at 500 MHz (2.000 ns), with 32 engines
in 4 groups of 8 and 16 droop sensors. Three loops share it. The droop path
answers a sensed droop within one cycle with a clock stretch and within three
with a grant cap. The grant path decides every cycle which engines may issue,
under a budget whose rise is limited per cycle. The power path estimates the
energy of every 256-cycle block, keeps three windowed averages under their
limits with one PI loop each, and steps the voltage and frequency operating
point when the limit holds for long.

The unit documents hold the detail:

.. toctree::
   :maxdepth: 1

   dpc_interface
   dpc_droop
   dpc_grant
   dpc_power
   dpc_verification

Units and data flow
-------------------

.. code-block:: text

    sensor_code_i --> hm_dpc_sense --codes--> hm_dpc_droop --> clk_stretch_o
                           | min, fail-safe        | droop cap
    ready_i ----------------------------------> hm_dpc_grant --> grant_o
                                                 ^ power budget | demand
    issue_class_i, grant_o --> hm_dpc_energy --> hm_dpc_limit --+
                                 ^ scale   | block_start | policy
                                 +---- hm_dpc_pstate <---+
                                        | tgt_*, ratio_*, pll_lock_i
    APB --> hm_dpc_regs --> configuration of every unit, irq_o
                  ^ status, events and counters of every unit

.. list-table::
   :header-rows: 1
   :widths: 16 64

   * - Unit
     - Function
   * - hm_dpc_sense
     - Per-sensor offset with saturation, valid range, faulty marks, the
       minimum tree over the valid sensors, minimum holds and the fail-safe
       flag.
   * - hm_dpc_droop
     - Emergency and warning compares on the codes of the current cycle, the
       clock stretch and the droop cap with their hold and release, droop
       events and counters.
   * - hm_dpc_grant
     - Fraction accumulator from budget to allowance, eligibility with grants
       in flight, round-robin selection by a prefix count, the ramp cap and
       the budget in force, and the requested activity (``demand``).
   * - hm_dpc_energy
     - Block counter and ``block_start``, per-cycle energy from the classes
       issued, the block sum scaled by the P-state energy scale, and the
       three averages with one shared adder.
   * - hm_dpc_limit
     - One PI loop per window with one shared multiplier, anti-windup, the
       power budget, the throttle level and the policy pulse.
   * - hm_dpc_pstate
     - P-state table lookup, the entry sequence, step up and step down with
       their order of voltage target and ratio, settle time, timeouts and the
       energy scale in force.
   * - hm_dpc_regs
     - APB4 slave, registers in force at once, shadows and their copy at a
       block start, clear strobes, interrupt status and line.

hm_dpc_grant keeps its selection pipeline in hm_dpc_grant_select. Two
wrappers of Harmattan-MPM are reused: ``hm_sync`` (two-flop synchronizer,
for ``pll_lock_i``) and ``hm_reset_sync`` (asynchronous assertion, synchronous
deassertion of ``rst_ni``). All state is in flops. The largest array is the
P-state table at 240 bits, so no RAM macro is used.

Shared types
------------

``hm_dpc_pkg`` holds the sizes, number formats, configuration and status
structs and the structs between units. ``hm_dpc_reg_pkg`` holds the register
map, field positions and reset values, and ``sw/hm_dpc_regs.h`` mirrors it for
software. Budgets are in 1/16 operation per cycle (``budget_t``, 0 to 512),
energies are integers in units of the class weights (``energy_t``, 24 bits),
and the energy scale has 8 fraction bits (``scale_t``, 256 is unity).

Block time base
---------------

``hm_dpc_energy`` owns the block counter. It counts 256 cycles from reset and
drives ``block_start`` high in cycle 0 of every block, the first cycle after
reset included. The grant ramp works on its own 64-cycle ramp window and does
not read the block counter.

.. list-table::
   :header-rows: 1
   :widths: 30 50

   * - Once a block
     - Where
   * - Copy of the shadows into the set in force, at the edge that ends the
       ``block_start`` cycle when an apply is pending
     - hm_dpc_regs
   * - Block energy scaled, three averages updated, ``average_valid``
     - hm_dpc_energy (power document)
   * - Three PI loops, power budget, throttle level, ``policy.valid``
     - hm_dpc_limit (power document)
   * - Policy step of the P-state
     - hm_dpc_pstate (power document)

The set in force of the shadows changes in cycle 1 of a block, never in
another cycle. The once-a-block work for block k runs in cycles 0 to 30 of
block k+1, so every step of it reads one consistent set. The energy of cycle 0
is weighed with the set of the block before, as every cycle is weighed with
the set in force in it.

Pipelines and latencies
-----------------------

Latencies are in cycles from the cycle t in which the input is on the pins.

.. list-table::
   :header-rows: 1
   :widths: 40 12 30

   * - Path
     - Latency
     - Where it is set
   * - ``sensor_code_i`` to sensor validity and below-range flag
     - 0
     - droop document
   * - Emergency sample to ``clk_stretch_o``
     - 1
     - droop document
   * - Warning sample to ``droop_cap.active``
     - 1
     - droop document
   * - Warning sample to capped grants
     - 3 at most
     - grant document
   * - Sensor codes to the minimum over valid sensors
     - 3
     - droop document
   * - ``ready_i`` to the ``grant_o`` that it allows
     - 3
     - grant document
   * - ``ENGINE_EN`` cleared to the engine gone from ``grant_o``
     - 0 (cycle of the value in force)
     - grant document
   * - Last cycle of block k to its raw energy
     - cycle 1 of block k+1
     - power document
   * - Raw energy to the three averages (``average_valid``)
     - cycle 13 of block k+1
     - power document
   * - Averages to the power budget in force and ``policy.valid``
     - cycle 30 of block k+1
     - power document
   * - APB write to a register in force at once
     - 1
     - this document
   * - APB write to a shadowed register
     - at the next block start after ``APPLY``, then 1
     - this document
   * - Unit event to ``IRQ_STS``, to ``irq_o``
     - 1, 2
     - interface document
   * - ``pll_lock_i`` to the P-state unit
     - 2 (synchronizer)
     - power document

The longest input path is the fast droop path, from ``sensor_code_i`` to
``clk_stretch_o`` and ``droop_cap.active`` in the cycle of the sample. No
offset is added on it: each raw code is compared with bounds that already have
the offset taken off, formed from configuration registers beside the path, so
what is left is one compare per sensor and bound, the OR over 16 sensors and
the flop (droop document, section Fast path).

Registers
---------

hm_dpc_regs follows the register file of Harmattan-MPM. The address is decoded
in the setup cycle into a registered one-hot select of the register words, and
the access cycle runs only the AND-OR read multiplexer and the write enables.
Write data is merged by byte lanes, clamped and written at the end of the
access cycle.

- Registers in force at once are flops that drive the unit configuration
  directly.
- Each shadowed register has two flops: the shadow that software writes and
  reads, and the copy in force that the units see. The copy is loaded from
  every shadow at once, at the edge that ends a ``block_start`` cycle with a
  pending request.
- Clear strobes toward the units (counters, sensor faults, P-state error) are
  registered, so they are high in the cycle after the access cycle. The
  minimum-hold clear is the exception: it is high in the access cycle of the
  read, from the registered select, so that the hold restarts from the sample
  that the read did not return.
- The interrupt status bits are sticky flops, set by one-cycle events from the
  units and by the apply. The event is ORed in after the clear, so an event
  meets its clear and wins. ``irq_o`` is a flop.

Telemetry is not copied. The read multiplexer selects the unit status ports,
which are all flops in their units.

Reset
-----

``rst_ni`` passes ``hm_reset_sync`` in ``hm_dpc_top``. Its output resets every
unit asynchronously, and its release reaches every flop at the same edge.
Every control flop of the block is reset. Data flops that are always loaded
before they are read may go without reset where the unit document says so.
While the internal reset is low:

- ``pready_o`` is low, so no APB transfer completes,
- no engine is granted, and the ramp cap restarts from 0,
- ``clk_stretch_o``, ``tgt_valid_o`` and ``ratio_valid_o`` are low,
- the lock synchronizer is held at zero.

``pready_o`` stays low in the first cycle after reset as well, because the
registered select of a transfer whose access phase straddles the end of reset
was cleared by the reset. The access cycle is then repeated as a new capture
and completes one cycle later.

Clocking
--------

Every flop of the block is on ``clk_i``, the die's always-on control clock,
and so is the far end of every port but ``pll_lock_i``: the APB master, the
engines' issue stages, the sensors' output registers, the regulator link and
the PLL's control logic (interface document, section Port clocks). The clock
stretch and the P-state ratio act on the core clock of the engines' execution
pipelines behind their issue stages, which the block never sees. Each engine
crosses from its issue stage into that clock in its own hand-over, under the
engine requirements of the interface document. ``pll_lock_i`` is the only
asynchronous input besides the reset.

The constraints are in ``syn/hm_dpc_top.sdc``: a 2000 ps clock on ``clk_i``,
separate minimum and maximum input and output delays against it on every data
port, and no false or multicycle path. ``pll_lock_i`` is timed as a data input
as well, which covers the first flop of its synchronizer. ``grant_o`` and
``ready_i`` have maximum delays of 1500 ps instead of the 520 ps of the other
ports, because an engine closes a path from ``grant_o`` back to ``ready_i``
within the cycle. The block then drives ``grant_o`` by 480 ps and takes
``ready_i`` from 1500 ps, and the 1020 ps between them are the engine's share
(interface document, section Engine issue). ``make synth-dpc`` synthesizes
the block at the slow ASAP7 corner against these constraints.

A reset of the block alone is asserted from a flop on ``clk_i``, so that its
outputs change together after one edge (interface document, section Reset).
