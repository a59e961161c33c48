Interface
=========

``hm_top`` has one clock, one asynchronous active-low reset, an APB4 slave for
configuration and telemetry, a target-voltage port, two ADC sample ports, one
fault line per power stage, the phase drive pins, the fine-delay port to the
external delay line and an interrupt. Every input except ``rst_ni`` and
``stage_fault_i`` is synchronous to the rising edge of ``clk_i``. No output has
a combinational path from an input. ``prdata_o`` and ``pslverr_o`` are a
multiplexer and a few gates after flops (see `Read path`_).

In this note "cycle c" is the clock cycle in which an input is seen at a rising
edge, and "from cycle c+1" means the value a flop takes at the edge that ends
cycle c.

Every port, register field and format below is that of the full-size block.
``HM_SMALL`` is the size of the formal proofs, and only the modulator rules are
specified for it (modulator document).

Ports
-----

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
     - Clock, 480 MHz nominal. Every flop of the block uses the rising edge.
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
       Every transfer started after reset completes with zero wait states.
   * - ``pslverr_o``
     - out
     - 1
     - High in the access cycle of a refused transfer (see `Errors`_), low in
       every other cycle.
   * - ``tgt_valid_i``
     - in
     - 1
     - Target valid. A target is taken at a rising edge where valid and
       ready are both high.
   * - ``tgt_ready_o``
     - out
     - 1
     - Target ready. Low in reset and while ``CTRL.EN`` is clear, high
       otherwise, so the port never stalls an enabled block.
   * - ``tgt_code_i``
     - in
     - 12
     - Target voltage code, 0.25 mV per LSB.
   * - ``tgt_slew_i``
     - in
     - 3
     - Slew code. The ramp moves by 0.625 mV/us times ``2^code``.
   * - ``vadc_valid_i``
     - in
     - 1
     - Voltage sample valid, nominally once per slot (32 cycles).
   * - ``vadc_data_i``
     - in
     - 10
     - Voltage sample, two's complement, 0.5 mV per LSB about ``VADC_CENTER``.
   * - ``iadc_valid_i``
     - in
     - 1
     - Current sample valid, nominally once per slot.
   * - ``iadc_phase_i``
     - in
     - 4
     - Phase of the current sample. The ADC visits all 16 phases in turn,
       whatever the phase count.
   * - ``iadc_data_i``
     - in
     - 8
     - Current sample, unsigned raw code: the phase's average current since
       its previous sample.
   * - ``stage_fault_i``
     - in
     - 16
     - One fault line per power stage, active high, asynchronous. Each line
       passes a two-flop synchronizer.
   * - ``phase_pwm_o``
     - out
     - 16
     - Phase drive level. The stage drives high when ``phase_en_o`` and
       ``phase_pwm_o`` are both high and low when only ``phase_en_o`` is high.
   * - ``phase_en_o``
     - out
     - 16
     - Phase drive enable. Low is tri-state.
   * - ``fine_strobe_o``
     - out
     - 1
     - Loads ``fine_code_o`` into the delay line for phase ``fine_phase_o``.
   * - ``fine_phase_o``
     - out
     - 4
     - Phase that the strobe names.
   * - ``fine_code_o``
     - out
     - 5
     - Retard of the next falling edge, in 1/32 of a clock period.
   * - ``irq_o``
     - out
     - 1
     - Interrupt, level, active high. See `Interrupt`_.

Sample and fault timing
~~~~~~~~~~~~~~~~~~~~~~~

A voltage or current sample is taken at the rising edge where its valid is
high, and the data must be stable around that edge. The sensing and
reference document (section Sample validity) gives how closely spaced samples
are treated. A stage fault line is sampled by the first synchronizer flop at
every edge, and the protection document (section Invariant 5) gives the cycles
to a safe pin state.

Target port
~~~~~~~~~~~

The port is a valid/ready handshake. A target is taken at once whenever it
arrives, also during a ramp or a boost. The ramp then heads from its present
value towards the newest target, and a boost in progress runs its count to the
end. A code outside ``VLIMIT`` is clamped to it and raises the ``TGT_CLAMP``
event. The sensing and reference document (section Reference) gives the
per-slot step.

Phase drive
~~~~~~~~~~~

While ``CTRL.EN`` is clear every phase is tri-stated (``phase_en_o`` and
``phase_pwm_o`` both zero). While the loop runs, the active phases are driven
and the shed phases are tri-stated. A fault takes every phase to its action
state, low or tri-state, as the protection document describes.

Fine-delay port
~~~~~~~~~~~~~~~

The external delay line must behave exactly as follows, and the testbench
model implements this.

- A strobe in cycle t loads ``fine_code_o`` for phase ``fine_phase_o``.
- The first falling edge of that phase's ``phase_pwm_o`` after cycle t is
  retarded by code/32 of a clock period, and the code is then spent.
- A falling edge with no code loaded is not retarded.

The block issues a strobe at least one cycle before the coarse fall it
retards, and only for a fall that will happen. No strobe is issued in reset,
in the first cycle after reset, while the loop is idle, or for a phase that
protection holds low. A strobe decided in the last running cycle is still
issued in the first idle cycle, and its pin falls in the next.

Reset
-----

There is one clock domain and one reset. ``rst_ni`` asserts the internal reset
at once, without a clock. Its deassertion passes two flops of the reset
synchronizer, so the internal reset ends at the second rising edge of ``clk_i``
after ``rst_ni`` rises (one edge more or less if ``rst_ni`` rises within the
recovery window of that edge). "The first cycle after reset" is the cycle that
starts at that edge.

.. list-table::
   :header-rows: 1
   :widths: 28 30 30

   * - Output
     - In reset
     - First cycle after reset
   * - ``phase_pwm_o``, ``phase_en_o``
     - 0 (tri-state)
     - 0, and 0 until ``CTRL.EN`` is set
   * - ``fine_strobe_o``, ``fine_phase_o``, ``fine_code_o``
     - 0
     - 0
   * - ``tgt_ready_o``
     - 0
     - 0, and 0 until ``CTRL.EN`` is set
   * - ``prdata_o``, ``pslverr_o``
     - 0
     - 0
   * - ``pready_o``
     - 0
     - 0, high from the second cycle
   * - ``irq_o``
     - 0
     - 0

No port accepts a transfer while the logic behind it is in reset. ``pready_o``
and ``tgt_ready_o`` are low, ADC samples are not registered, and the fault
synchronizer is held at zero. A stage fault present when reset ends is first
sampled at the edge that ends the first cycle after reset.

An APB transfer whose setup cycle is the first cycle after reset completes in
the second cycle with zero wait states. An access phase that is already under
way when reset ends sees ``pready_o`` low in the first cycle after reset and
completes in the second. Every register holds its reset value, every event
counter and status bit is zero, and no apply is pending. The time base starts
at cycle 0 of slot 0 in the first cycle after reset.

APB4 slave
----------

Every register is 32 bits wide at a word address in a 4 KB window. A transfer
has a setup cycle (``psel_i`` high, ``penable_i`` low) and an access cycle
(both high), and ``pready_o`` is high in every access cycle out of reset.
Transfers can follow each other back to back, with the next setup cycle right
after an access cycle.

- A read returns the register's value in the access cycle. An event or update
  in that same cycle is not included.
- A write takes effect at the edge that ends the access cycle. The register
  reads back the new value from the next cycle, and the unit configuration it
  drives changes in that cycle too, unless the register is shadowed or the
  table says otherwise.
- ``pstrb_i`` is honoured on every writable register. A byte whose strobe is
  low keeps its bits, and on a write-one-to-clear or write-only register its
  ones have no effect.
- Bits not listed in a register read as zero and ignore writes. A written
  field value outside its range is clamped as the field table says, and it
  reads back clamped.

Errors
~~~~~~

``pslverr_o`` is raised, and the transfer changes nothing, in these cases:

- a read or write of an unmapped address (a read returns zero),
- a write to a read-only register,
- a write to a coefficient register (``KP0`` to ``DFILT1``) whose bank is the
  bank in force, or whose bank is the one an armed apply will bring into force.

Reads never fail on a mapped address. A read of a write-only register returns
zero.

Read path
~~~~~~~~~

The address is decoded in the setup cycle into a registered one-hot select.
In the access cycle the select drives an AND-OR multiplexer of the register
words, and ``prdata_o`` is its output gated by a registered read flag. The
error flags for unmapped and read-only addresses are registered the same way,
and the bank check is made in the access cycle from registers. We keep the
decode out of the access cycle so that neither the 12-bit compare nor the
input delay of ``paddr_i`` is in series with the multiplexer at 480 MHz.

Shadow registers and apply
--------------------------

``PHASES``, ``TIMING``, ``LOADLINE``, ``BALANCE`` and ``BANK`` are shadowed.
Software writes the shadow and reads the shadow back. The values in force are
those the units use. The phase count and bank in force can be read in
``STATUS``.

An apply passes three states:

#. **Pending.** Writing 1 to ``APPLY`` sets the request
   (``STATUS.APPLY_PENDING``).
#. **Armed.** The request is armed at the edge that starts the next
   ``last_window_start`` cycle. An APPLY write whose access cycle is before
   that cycle is armed there. One whose access cycle is that cycle or later
   waits for the next period's last window, one whole period more. At arming,
   every shadow is copied into a pending set, including a shadow write whose
   access cycle is the cycle before ``last_window_start``.
   ``STATUS.APPLY_ARMED`` and ``mod_cfg.apply_armed`` are high from the
   ``last_window_start`` cycle to the last cycle of the period.
   ``mod_cfg.nph_next`` shows the pending phase count while armed and the
   count in force otherwise.
#. **Copied.** At the edge that starts the next ``period_start`` cycle the
   pending set becomes the set in force, and the ``APPLY_DONE`` event is
   raised. Every unit therefore sees the new values from the ``period_start``
   cycle on. ``mod_cfg.min_on_ahead``, ``mod_cfg.min_off_ahead`` and
   ``mod_cfg.max_on_ahead`` give the timing limits of the next cycle, so they
   show the pending values from the last cycle of the period.

At one phase the last window is the whole period, so ``last_window_start`` and
``period_start`` fall in the same cycle. An apply armed at that edge is copied
one period later, and a request set in the meantime is armed at the edge of
that copy. When that copy changes the count, such a request is armed at the
new count's last window start.

A shadow write after arming lands in the shadow only, and waits for the next
apply. In particular, a write whose access cycle is the last cycle of a period
meets the copy and waits. A second APPLY write while an apply is armed sets a
new request, which is armed at the next period's last window. A write of 1 to
``APPLY`` while a request is already pending changes nothing.

The duty limit is computed from the pending ``TIMING`` values and registered at
the copy, so it changes in the same cycle as ``min_off`` and ``max_on``. The
formula and format are in the microarchitecture document (section Number
formats).

The time base runs whatever ``CTRL.EN``, so an apply completes while the loop
is idle.

Interrupt
---------

Each interrupt source has a sticky status bit in ``IRQ_STS`` and an enable bit
in ``IRQ_EN``. A status bit is set in the cycle after its event and stays set
until software writes 1 to it. ``irq_o`` is registered and is the OR of the
status bits whose enable is set. It rises in the second cycle after the event
(one cycle after the status bit), and falls in the second cycle after the
access cycle of the clear, or of the ``IRQ_EN`` write that disables the last
set bit.

.. list-table::
   :header-rows: 1
   :widths: 6 16 58

   * - Bit
     - Name
     - Event
   * - 0
     - ``FAULT``
     - A bit of ``FAULT_STS`` whose source is enabled in ``FAULT_EN`` rises.
       The event is the first cycle in which the bit reads 1. A bit that
       stays set because its source is still active raises no new event.
   * - 1
     - ``RAMP_DONE``
     - The ramp reaches its target (sensing and reference document, section
       Reference).
   * - 2
     - ``BOOST``
     - A boost starts (compensator document, section Large-undershoot
       boost).
   * - 3
     - ``APPLY_DONE``
     - An armed apply is copied. The status bit is set in the
       ``period_start`` cycle that the copy starts.
   * - 4
     - ``TGT_CLAMP``
     - A target was clamped to ``VLIMIT``.
   * - 5
     - ``VFULL``
     - A voltage sample at full scale.
   * - 6
     - ``VDROP``
     - A voltage sample kept from the loop because it came early.
   * - 7
     - ``CMD_LIMIT``
     - The modulator limited a command to keep its rules (modulator
       document, sections Run of high phases and Events).

Event counters
--------------

Six 16-bit counters count their events. Each counts the cycles in which its
event input is high, which is once per event because every unit pulses an
event for one cycle. A counter saturates at 65535. Writing 1 to a bit of
``CNT_CLEAR`` sets that counter to zero at the edge that ends the access
cycle. The counters run whatever ``CTRL.EN``.

Register map
------------

Access types: RW read-write, RO read-only, W1C read, write one to clear, WO
write-only (reads zero). "Shadow" marks a register whose write takes effect at
the copy of an armed apply. Every other write takes effect from the cycle after
its access cycle.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 8 14

   * - Offset
     - Name
     - Access
     - Shadow
     - Reset
   * - 0x000
     - ``ID``
     - RO
     -
     - 0x484D0101
   * - 0x004
     - ``CTRL``
     - RW
     -
     - 0x00000000
   * - 0x008
     - ``APPLY``
     - WO
     -
     - 0x00000000
   * - 0x00C
     - ``STATUS``
     - RO
     -
     - 0x00000004
   * - 0x010
     - ``PHASES``
     - RW
     - yes
     - 0x00000004
   * - 0x014
     - ``TIMING``
     - RW
     - yes
     - 0x02000202
   * - 0x018
     - ``LOADLINE``
     - RW
     - yes
     - 0x00000000
   * - 0x01C
     - ``BALANCE``
     - RW
     - yes
     - 0x00001060
   * - 0x020
     - ``BANK``
     - RW
     - yes
     - 0x00000000
   * - 0x030
     - ``VADC_CENTER``
     - RW
     -
     - 0x00000BB8
   * - 0x034
     - ``VLIMIT``
     - RW
     -
     - 0x0FA00000
   * - 0x038
     - ``TARGET``
     - RO
     -
     - 0x00000000
   * - 0x03C
     - ``RAMP``
     - RO
     -
     - 0x00000000
   * - 0x040
     - ``SENSE_CFG``
     - RW
     -
     - 0x00000044
   * - 0x050, 0x054, 0x058
     - ``KP0``, ``KI0``, ``KD0``
     - RW
     -
     - 0x00000000
   * - 0x05C
     - ``DFILT0``
     - RW
     -
     - 0x00000000
   * - 0x060, 0x064, 0x068
     - ``KP1``, ``KI1``, ``KD1``
     - RW
     -
     - 0x00000000
   * - 0x06C
     - ``DFILT1``
     - RW
     -
     - 0x00000000
   * - 0x070
     - ``BOOST_CFG``
     - RW
     -
     - 0x00000FFF
   * - 0x074
     - ``BOOST_TIME``
     - RW
     -
     - 0x02000040
   * - 0x078
     - ``MANUAL_DUTY``
     - RW
     -
     - 0x00000000
   * - 0x07C
     - ``DUTY``
     - RO
     -
     - 0x00000000
   * - 0x080
     - ``COMP_DUTY``
     - RO
     -
     - 0x00000000
   * - 0x100
     - ``FAULT_EN``
     - RW
     -
     - 0x0000000D
   * - 0x104
     - ``FAULT_ACT``
     - RW
     -
     - 0x00000000
   * - 0x108
     - ``FAULT_STS``
     - W1C
     -
     - 0x00000000
   * - 0x10C
     - ``FAULT_RAW``
     - RO
     -
     - live
   * - 0x110
     - ``OVUV``
     - RW
     -
     - 0x0E100000
   * - 0x114
     - ``OC_CFG``
     - RW
     -
     - 0x000403FF
   * - 0x118
     - ``STAGE_PHASES``
     - RO
     -
     - 0x00000000
   * - 0x11C
     - ``OC_PHASES``
     - RO
     -
     - 0x00000000
   * - 0x120
     - ``IRQ_STS``
     - W1C
     -
     - 0x00000000
   * - 0x124
     - ``IRQ_EN``
     - RW
     -
     - 0x00000000
   * - 0x180 + 4p
     - ``CAL0`` to ``CAL15``
     - RW
     -
     - 0x01000000
   * - 0x200
     - ``V_AVG``
     - RO
     -
     - 0x00000000
   * - 0x204
     - ``I_TOTAL``
     - RO
     -
     - 0x00000000
   * - 0x208
     - ``I_TOTAL_AVG``
     - RO
     -
     - 0x00000000
   * - 0x240 + 4p
     - ``I_PHASE_AVG0`` to ``I_PHASE_AVG15``
     - RO
     -
     - 0x00000000
   * - 0x280 + 4p
     - ``TRIM0`` to ``TRIM15``
     - RO
     -
     - 0x00000000
   * - 0x300
     - ``CNT_OC_TRUNC``
     - RO
     -
     - 0x00000000
   * - 0x304
     - ``CNT_BOOST``
     - RO
     -
     - 0x00000000
   * - 0x308
     - ``CNT_RUNT``
     - RO
     -
     - 0x00000000
   * - 0x30C
     - ``CNT_LIMIT``
     - RO
     -
     - 0x00000000
   * - 0x310
     - ``CNT_DROP``
     - RO
     -
     - 0x00000000
   * - 0x314
     - ``CNT_CLIP``
     - RO
     -
     - 0x00000000
   * - 0x33C
     - ``CNT_CLEAR``
     - WO
     -
     - 0x00000000

Every other address in the window is unmapped. The reset value of a read-only
telemetry register is what its unit shows in reset, which is zero for every
one of them. ``FAULT_RAW`` shows live sources from the first cycle after
reset.

Control and status
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 8 16 8 52

   * - Register
     - Bits
     - Field
     - Reset
     - Meaning
   * - ``ID``
     - 31:16
     - ``BLOCK``
     - 0x484D
     - Block code, "HM" in ASCII.
   * - ``ID``
     - 15:8
     - ``MAJOR``
     - 0x01
     - Major revision. This document describes revision 1.1.
   * - ``ID``
     - 7:0
     - ``MINOR``
     - 0x01
     - Minor revision.
   * - ``CTRL``
     - 0
     - ``EN``
     - 0
     - Enable. The loop runs while ``EN`` is set and no enabled fault is
       latched (``STATUS.RUN``).
   * - ``CTRL``
     - 1
     - ``MANUAL``
     - 0
     - Manual duty mode. The compensator issues ``MANUAL_DUTY`` in place of
       its PID output.
   * - ``APPLY``
     - 0
     - ``APPLY``
     - 0
     - Writing 1 requests an apply of the shadows.
   * - ``STATUS``
     - 2:0
     - ``NPH``
     - 4
     - Phase count in force, as log2 of the count.
   * - ``STATUS``
     - 3
     - ``APPLY_PENDING``
     - 0
     - An apply is requested and not yet armed.
   * - ``STATUS``
     - 4
     - ``APPLY_ARMED``
     - 0
     - An apply is armed and will be copied at the next period start.
   * - ``STATUS``
     - 5
     - ``RUN``
     - 0
     - The loop runs.
   * - ``STATUS``
     - 6
     - ``BOOST``
     - 0
     - A boost is in progress.
   * - ``STATUS``
     - 7
     - ``FAULT``
     - 0
     - Some bit of ``FAULT_STS`` is set.
   * - ``STATUS``
     - 8
     - ``BANK``
     - 0
     - Coefficient bank in force.

Shadowed registers
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 8 16 8 52

   * - Register
     - Bits
     - Field
     - Reset
     - Meaning
   * - ``PHASES``
     - 2:0
     - ``NPH``
     - 4
     - Phase count as log2 of the count (0 is one phase, 4 is 16). A value
       above 4 is written as 4.
   * - ``TIMING``
     - 4:0
     - ``MIN_ON``
     - 2
     - Minimum on-time in cycles, 0 to 31.
   * - ``TIMING``
     - 12:8
     - ``MIN_OFF``
     - 2
     - Minimum off-time in cycles, 0 to 31.
   * - ``TIMING``
     - 25:16
     - ``MAX_ON``
     - 512
     - Maximum on-time in cycles, 1 to 512, where 512 sets no limit. 0 is
       written as 1, and a value above 512 as 512.
   * - ``LOADLINE``
     - 15:0
     - ``R_LL``
     - 0
     - Load-line resistance, ``rll_t``.
   * - ``BALANCE``
     - 0
     - ``EN``
     - 0
     - Current balance enable.
   * - ``BALANCE``
     - 7:4
     - ``SHIFT``
     - 6
     - Balance integrator scale (protection document, section Current
       balance).
   * - ``BALANCE``
     - 13:8
     - ``LIMIT``
     - 16
     - Trim clamp in whole fine steps.
   * - ``BANK``
     - 0
     - ``SEL``
     - 0
     - Coefficient bank to bring into force.

Reference, sensing and compensator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 8 16 8 52

   * - Register
     - Bits
     - Field
     - Reset
     - Meaning
   * - ``VADC_CENTER``
     - 11:0
     - ``CENTER``
     - 3000
     - Voltage ADC window centre, target-code units.
   * - ``VLIMIT``
     - 11:0
     - ``VMIN``
     - 0
     - Lowest accepted target code.
   * - ``VLIMIT``
     - 27:16
     - ``VMAX``
     - 4000
     - Highest accepted target code.
   * - ``TARGET``
     - 11:0
     - ``TARGET``
     - 0
     - Newest target after the clamp.
   * - ``RAMP``
     - 27:0
     - ``RAMP``
     - 0
     - Ramp value, ``ramp_t``.
   * - ``RAMP``
     - 31
     - ``BUSY``
     - 0
     - The ramp has not reached the target.
   * - ``SENSE_CFG``
     - 3:0
     - ``V_SHIFT``
     - 4
     - Voltage averaging shift (sensing and reference document, section
       Averages).
   * - ``SENSE_CFG``
     - 7:4
     - ``I_SHIFT``
     - 4
     - Current averaging shift.
   * - ``SENSE_CFG``
     - 15:8
     - ``VMISS``
     - 0
     - Missing-sample limit in slots, 0 turns the check off.
   * - ``KPb``, ``KIb``, ``KDb``
     - 15:0
     - ``COEF``
     - 0
     - PID coefficients of bank b, ``coef_t`` (compensator document, section
       Control law). The bank in force is driven to the compensator.
   * - ``DFILTb``
     - 2:0
     - ``SHIFT``
     - 0
     - Derivative filter shift of bank b. The filter coefficient is
       ``2^-SHIFT`` (compensator document, section Derivative filter). 0, the
       reset value, turns the filter off, and the derivative term is then
       exactly the unfiltered one. A value above 4 is written as 4.
   * - ``BOOST_CFG``
     - 11:0
     - ``THR``
     - 4095
     - Boost threshold on the voltage error, target codes.
   * - ``BOOST_TIME``
     - 9:0
     - ``CYCLES``
     - 64
     - Boost length in cycles. Values below one slot act as one slot.
   * - ``BOOST_TIME``
     - 25:16
     - ``HOLDOFF``
     - 512
     - Cycles after a boost in which no boost starts.
   * - ``MANUAL_DUTY``
     - 17:0
     - ``DUTY``
     - 0
     - Manual duty, ``comp_duty_t``. Not shadowed, in force from the next
       slot (see below).
   * - ``DUTY``
     - 13:0
     - ``DUTY``
     - 0
     - Command in force at the modulator, ``duty_t``.
   * - ``COMP_DUTY``
     - 17:0
     - ``DUTY``
     - 0
     - Latest compensator output, ``comp_duty_t``.

``MANUAL_DUTY`` and ``CTRL.MANUAL`` are not shadowed. Both reach the
compensator in the cycle after the access cycle, and the compensator takes
them in cycle 0 of every slot (compensator document, section Manual mode). A
write whose access cycle is in slot n, its last cycle included, is therefore in
force from slot n+1.

Protection
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 8 16 8 52

   * - Register
     - Bits
     - Field
     - Reset
     - Meaning
   * - ``FAULT_EN``
     - 5:0
     - ``EN``
     - 0x0D
     - Source enables, one bit per source: 0 OV, 1 UV, 2 OC, 3 STAGE, 4
       VMISS, 5 ISTALE. OV, OC and STAGE are enabled out of reset. UV and
       ISTALE are live at start-up, so software enables them once the rail
       is up.
   * - ``FAULT_ACT``
     - 5:0
     - ``ACT``
     - 0
     - Action per source, 1 is tri-state, 0 is low.
   * - ``FAULT_STS``
     - 5:0
     - ``LATCH``
     - 0
     - Latched sources. Writing 1 to a bit sends a clear strobe to
       protection in the cycle after the access cycle.
   * - ``FAULT_RAW``
     - 5:0
     - ``RAW``
     - live
     - Live sources, whatever the enables.
   * - ``OVUV``
     - 11:0
     - ``UV``
     - 0
     - Undervoltage threshold, target-code units.
   * - ``OVUV``
     - 27:16
     - ``OV``
     - 3600
     - Overvoltage threshold, target-code units.
   * - ``OC_CFG``
     - 10:0
     - ``THR``
     - 1023
     - Overcurrent threshold, calibrated current units. 2047 turns
       truncation off.
   * - ``OC_CFG``
     - 23:16
     - ``PERIODS``
     - 4
     - Consecutive truncated periods that latch the overcurrent fault, 0
       acts as 1.
   * - ``STAGE_PHASES``
     - 15:0
     - ``LATCH``
     - 0
     - Phases whose stage fault is latched.
   * - ``OC_PHASES``
     - 15:0
     - ``LATCH``
     - 0
     - Phases whose overcurrent fault is latched.
   * - ``IRQ_STS``
     - 7:0
     - ``STS``
     - 0
     - Interrupt status, bits as in `Interrupt`_.
   * - ``IRQ_EN``
     - 7:0
     - ``EN``
     - 0
     - Interrupt enables.

The protection document (section Fault latch and action) gives how a clear
strobe, an enable change and a live source combine. A clear strobe acts in the
cycle after the access cycle, so a ``FAULT_STS`` read in the next transfer
already shows its result.

Calibration and telemetry
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 8 16 8 52

   * - Register
     - Bits
     - Field
     - Reset
     - Meaning
   * - ``CALp``
     - 7:0
     - ``OFFSET``
     - 0
     - Current offset of phase p, raw ADC codes.
   * - ``CALp``
     - 25:16
     - ``GAIN``
     - 256
     - Current gain of phase p, ``gain_t``.
   * - ``V_AVG``
     - 31:0
     - ``V``
     - 0
     - Averaged rail voltage, ``vrail_t`` sign-extended.
   * - ``I_TOTAL``
     - 31:0
     - ``I``
     - 0
     - Total current, ``itot_t`` sign-extended.
   * - ``I_TOTAL_AVG``
     - 31:0
     - ``I``
     - 0
     - Averaged total current, ``itot_t`` sign-extended.
   * - ``I_PHASE_AVGp``
     - 31:0
     - ``I``
     - 0
     - Averaged current of phase p, ``icur_t`` sign-extended.
   * - ``TRIMp``
     - 31:0
     - ``TRIM``
     - 0
     - Balance integrator of phase p, ``trim_acc_t`` sign-extended.
   * - ``CNT_OC_TRUNC``
     - 15:0
     - ``COUNT``
     - 0
     - Overcurrent truncations started.
   * - ``CNT_BOOST``
     - 15:0
     - ``COUNT``
     - 0
     - Boosts started.
   * - ``CNT_RUNT``
     - 15:0
     - ``COUNT``
     - 0
     - Pulses carried or extended to the minimum pulse.
   * - ``CNT_LIMIT``
     - 15:0
     - ``COUNT``
     - 0
     - Commands limited by the modulator rules.
   * - ``CNT_DROP``
     - 15:0
     - ``COUNT``
     - 0
     - Early voltage samples kept from the loop.
   * - ``CNT_CLIP``
     - 15:0
     - ``COUNT``
     - 0
     - Clipped falls: every designated fall not at its fall time and every
       run fall (modulator document, Clips), one count each.
   * - ``CNT_CLEAR``
     - 5:0
     - ``CLEAR``
     - 0
     - Writing 1 clears a counter: bit 0 ``CNT_OC_TRUNC``, 1 ``CNT_BOOST``,
       2 ``CNT_RUNT``, 3 ``CNT_LIMIT``, 4 ``CNT_DROP``, 5 ``CNT_CLIP``.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 36 52

   * - Case
     - Outcome
   * - Shadow write whose access cycle is the last cycle of a period, while
       an apply is armed
     - The copy takes the pending set, and the write lands in the shadow. It
       waits for the next apply.
   * - Shadow write after arming, in any cycle of the last window
     - Lands in the shadow only and waits for the next apply.
   * - Shadow write in the cycle before ``last_window_start`` with an apply
       pending
     - Taken into the pending set at the arming edge, so it is copied.
   * - APPLY write in or after the ``last_window_start`` cycle
     - Armed at the next period's last window, so the copy comes one whole
       period later.
   * - APPLY write in the cycle before ``last_window_start``
     - Armed at that edge and copied at the next period start.
   * - Interrupt event in the access cycle of its write-one-to-clear
     - The event wins and the status bit stays set.
   * - Fault clear while the source is still active
     - The bit stays latched and no new ``FAULT`` event is raised.
   * - Target arriving during a ramp or a boost
     - Taken at once. The ramp heads for the new target, and the boost is not
       ended.
   * - Write to a coefficient or filter shift of the bank in force, or of the
       bank an armed apply brings into force
     - ``PSLVERR``, the register is unchanged.
   * - ``MANUAL_DUTY`` write in the last cycle of a slot
     - The new duty reaches the compensator in cycle 0 of the next slot and is
       in force in that slot.
   * - Counter read whose access cycle has an increment
     - The value before the increment is returned, and the counter
       increments.
   * - Counter clear whose access cycle has an increment
     - The counter becomes 1.
   * - Counter at 65535 with an increment
     - Stays at 65535.
   * - Write to a read-only register or an unmapped address
     - ``PSLVERR``, nothing changes.
   * - Read of an unmapped address
     - ``PSLVERR``, ``prdata_o`` is zero.
   * - ``IRQ_EN`` write and a new event in the same cycle
     - The status bit is set regardless of the enable, and ``irq_o`` follows
       both changes two cycles later.
