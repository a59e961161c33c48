// Directed and random tests of tb_top.

localparam logic [11:0] MappedAddresses[53] = '{
    12'h000,
    12'h004,
    12'h008,
    12'h00C,
    12'h010,
    12'h014,
    12'h018,
    12'h01C,
    12'h020,
    12'h030,
    12'h034,
    12'h038,
    12'h03C,
    12'h040,
    12'h050,
    12'h054,
    12'h058,
    12'h05C,
    12'h060,
    12'h064,
    12'h068,
    12'h06C,
    12'h070,
    12'h074,
    12'h078,
    12'h07C,
    12'h080,
    12'h100,
    12'h104,
    12'h108,
    12'h10C,
    12'h110,
    12'h114,
    12'h118,
    12'h11C,
    12'h120,
    12'h124,
    12'h180,
    12'h1BC,
    12'h200,
    12'h204,
    12'h208,
    12'h240,
    12'h27C,
    12'h280,
    12'h2BC,
    12'h300,
    12'h304,
    12'h308,
    12'h30C,
    12'h310,
    12'h314,
    12'h33C
};

// Read-write registers that a random write cannot use to stop the test
localparam logic [11:0] PlainRwAddresses[23] = '{
    12'h010,
    12'h014,
    12'h018,
    12'h01C,
    12'h020,
    12'h030,
    12'h034,
    12'h040,
    12'h060,
    12'h064,
    12'h068,
    12'h06C,
    12'h070,
    12'h074,
    12'h078,
    12'h104,
    12'h110,
    12'h114,
    12'h124,
    12'h180,
    12'h184,
    12'h1A0,
    12'h1BC
};

// Expected read-back of a read-write register after a full write, from the
// field table of the interface document
function automatic logic [31:0] written_value(logic [11:0] addr, logic [31:0] data);
  logic [31:0] value;
  value = data & hm_reg_mask(addr);
  case (addr)
    ADDR_PHASES: if (value[2:0] > 4) value[2:0] = 4;
    ADDR_DFILT0, ADDR_DFILT1: if (value[2:0] > 4) value[2:0] = 4;
    ADDR_TIMING: begin
      if (value[25:16] == 0) value[25:16] = 1;
      if (value[25:16] > 512) value[25:16] = 512;
    end
    default: ;
  endcase
  return value;
endfunction

// REGISTERS
task automatic test_reg_reset();
  logic [31:0] data;
  logic        slverr;
  logic [11:0] addr;
  do_reset();
  wait_cycles(3);
  foreach (MappedAddresses[i]) begin
    addr = MappedAddresses[i];
    if (addr == ADDR_FAULT_RAW) continue;
    reg_expect(addr, hm_reg_reset(addr));
  end
  reg_expect(ADDR_FAULT_RAW, 32'h0);
  for (int i = 0; i < 64; i++) begin
    addr = 12'($urandom) & 12'hFFC;
    if (hm_reg_access(addr) != ACC_NONE) continue;
    apb.apb_read(addr, data, slverr);
    if (!slverr || data != 0)
      tb_error($sformatf("unmapped read 0x%03h: slverr %b data %h", addr, slverr, data));
    apb.apb_write_err(addr, $urandom, 4'hF, slverr);
    if (!slverr) tb_error($sformatf("unmapped write 0x%03h accepted", addr));
  end
endtask

task automatic test_reg_access();
  logic [31:0] data;
  logic [31:0] old_value;
  logic [31:0] expected;
  logic [31:0] lanes;
  logic [ 3:0] strb;
  logic [11:0] addr;
  logic        slverr;
  do_reset();

  // Full writes and read-back
  foreach (PlainRwAddresses[i]) begin
    addr = PlainRwAddresses[i];
    repeat (3) begin
      data = $urandom;
      reg_write(addr, data);
      reg_expect(addr, written_value(addr, data));
    end
  end

  // Byte lanes
  foreach (PlainRwAddresses[i]) begin
    addr = PlainRwAddresses[i];
    repeat (4) begin
      reg_read(addr, old_value);
      data = $urandom;
      strb = 4'($urandom);
      for (int b = 0; b < 4; b++) lanes[8*b+:8] = strb[b] ? 8'hFF : 8'h00;
      reg_write(addr, data, strb);
      expected = written_value(addr, (old_value & ~lanes) | (data & lanes));
      reg_expect(addr, expected);
    end
  end

  // Read-only registers refuse writes and keep their value
  foreach (MappedAddresses[i]) begin
    addr = MappedAddresses[i];
    if (hm_reg_access(addr) != ACC_RO) continue;
    if (addr == ADDR_FAULT_RAW || addr == ADDR_STATUS) continue;
    reg_read(addr, old_value);
    reg_write_refused(addr, ~old_value);
    reg_expect(addr, old_value);
  end

  // Write-only registers read zero
  reg_expect(ADDR_APPLY, 32'h0);
  reg_expect(ADDR_CNT_CLEAR, 32'h0);

  // Coefficients: bank 0 is in force out of reset
  reg_write_refused(ADDR_KP0, 32'h1234);
  reg_write_refused(ADDR_KI0, 32'h1234);
  reg_write_refused(ADDR_KD0, 32'h1234);
  reg_expect(ADDR_KP0, 32'h0);
  reg_write(ADDR_KD1, 32'hFFFF_5678);
  reg_expect(ADDR_KD1, 32'h5678);

  // Write-one-to-clear with nothing set, and the interrupt enable
  reg_write(ADDR_IRQ_STS, 32'hFF);
  reg_expect(ADDR_IRQ_STS, 32'h0);
  reg_write(ADDR_FAULT_STS, 32'h3F);
  reg_expect(ADDR_FAULT_STS, 32'h0);

  // PPROT is ignored and the idle bus carries noise throughout
  apb.random_prot = 1'b0;
  reg_write(ADDR_VADC_CENTER, 32'h123);
  reg_expect(ADDR_VADC_CENTER, 32'h123);
  apb.random_prot = 1'b1;

  // Back-to-back transfers
  fork
    begin
      apb.apb_write(ADDR_BOOST_CFG, 32'h0AB);
      apb.apb_read(ADDR_BOOST_CFG, data, slverr);
      if (data != 32'h0AB || slverr) tb_error("back-to-back read after write");
    end
  join
endtask

// Apply timing, the late apply and the bank swap
task automatic write_in_cycle(input logic [11:0] addr, input logic [31:0] data,
                              input int unsigned slot, input int unsigned cycle);
  int unsigned position;
  position = (slot * 32 + cycle + 512 - 2) % 512;
  wait_slot_cycle(position / 32, position % 32);
  reg_write(addr, data);
endtask

task automatic test_apply();
  logic [31:0] status;
  do_reset();

  // Normal apply in mid period: copied at the next period start
  reg_write(ADDR_PHASES, 3);
  wait_slot_cycle(4, 10);
  reg_write(ADDR_APPLY, 1);
  reg_expect(ADDR_STATUS, 32'h0000_0008, 32'h0000_0018);
  wait_slot_cycle(15, 1);
  reg_expect(ADDR_STATUS, 32'h0000_0010, 32'h0000_0018);
  wait_slot_cycle(0, 2);
  reg_expect(ADDR_STATUS, 32'h0000_0003, 32'h0000_001F);

  // Apply whose access cycle is the last window start of 8 phases (slot 14):
  // it waits one whole period.
  reg_write(ADDR_PHASES, 4);
  write_in_cycle(ADDR_APPLY, 1, 14, 0);
  wait_slot_cycle(0, 3);
  reg_expect(ADDR_STATUS, 32'h0000_000B, 32'h0000_001F);
  wait_slot_cycle(0, 3);
  reg_expect(ADDR_STATUS, 32'h0000_0004, 32'h0000_001F);

  // Apply in the cycle old_value the last window start: armed at that edge
  reg_write(ADDR_PHASES, 2);
  write_in_cycle(ADDR_APPLY, 1, 14, 31);
  wait_slot_cycle(0, 3);
  reg_expect(ADDR_STATUS, 32'h0000_0002, 32'h0000_001F);

  // Shadow write in the last cycle of a period while armed waits for the next apply
  reg_write(ADDR_PHASES, 4);
  wait_slot_cycle(2, 0);
  reg_write(ADDR_APPLY, 1);
  write_in_cycle(ADDR_PHASES, 1, 15, 31);
  wait_slot_cycle(0, 3);
  reg_expect(ADDR_STATUS, 32'h0000_0004, 32'h0000_001F);
  reg_expect(ADDR_PHASES, 32'h1);
  apply_and_wait();
  reg_expect(ADDR_STATUS, 32'h0000_0001, 32'h0000_0007);

  // One phase: the last window is the whole period
  reg_write(ADDR_PHASES, 0);
  apply_and_wait();
  reg_write(ADDR_PHASES, 4);
  wait_slot_cycle(7, 0);
  reg_write(ADDR_APPLY, 1);
  wait_slot_cycle(0, 3);
  reg_expect(ADDR_STATUS, 32'h0000_0010, 32'h0000_001F);
  wait_slot_cycle(0, 3);
  reg_expect(ADDR_STATUS, 32'h0000_0004, 32'h0000_001F);

  // Bank swap at the period boundary; the pending bank is locked while armed
  reg_write(ADDR_KP1, 32'h0400);
  reg_write(ADDR_BANK, 1);
  wait_slot_cycle(3, 0);
  reg_write(ADDR_APPLY, 1);
  wait_slot_cycle(15, 4);
  reg_write_refused(ADDR_KP1, 32'h0555);
  reg_write_refused(ADDR_KP0, 32'h0222);
  wait_slot_cycle(0, 1);
  reg_expect(ADDR_STATUS, 32'h0000_0100, 32'h0000_0100);
  reg_write_refused(ADDR_KI1, 32'h0001);
  reg_write(ADDR_KI0, 32'h0001);
  reg_expect(ADDR_KP1, 32'h0400);
  reg_expect(ADDR_KI0, 32'h0001);

  // Apply done interrupt, with the clear meeting the next event
  reg_write(ADDR_IRQ_EN, 32'h08);
  reg_write(ADDR_APPLY, 1);
  do @(posedge clk); while (!model.s.irq_sts[IRQ_APPLY_DONE]);
  wait_cycles(4);
  if (irq !== 1'b1) tb_error("irq low after APPLY_DONE");
  reg_write(ADDR_APPLY, 1);
  wait_slot_cycle(15, 0);
  write_in_cycle(ADDR_IRQ_STS, 32'h08, 15, 31);
  reg_expect(ADDR_IRQ_STS, 32'h08);
  reg_write(ADDR_IRQ_STS, 32'h08);
  reg_expect(ADDR_IRQ_STS, 32'h00);
  wait_cycles(3);
  if (irq !== 1'b0) tb_error("irq high after the clear");

  // IRQ_EN write in the cycle of a new event: the status bit is set whatever
  // the enable, and irq_o follows both changes two cycles later.
  reg_write(ADDR_IRQ_EN, 32'h00);
  reg_write(ADDR_APPLY, 1);
  wait_slot_cycle(15, 0);
  write_in_cycle(ADDR_IRQ_EN, 32'h08, 15, 31);
  reg_expect(ADDR_IRQ_STS, 32'h08);
  if (irq !== 1'b1) tb_error("irq low after the enable met the event");
  reg_write(ADDR_IRQ_STS, 32'h08);
  reg_write(ADDR_IRQ_EN, 32'h00);
endtask

// Counter conflicts: the drop counter counts early voltage samples.
task automatic test_counters();
  logic [31:0] data;
  do_reset();
  send_vadc(10'd0);
  wait_cycles(3);
  send_vadc(10'd0);  // early
  wait_cycles(4);
  reg_expect(ADDR_CNT_DROP, 32'd1);

  // Clear meeting an increment leaves 1: the event pulses in the cycle after
  // the early sample, and the clear's access cycle is that cycle.
  wait_cycles(40);
  send_vadc(10'd0);
  fork
    begin
      wait_cycles(2);
      send_vadc(10'd0);
    end
    begin
      wait_cycles(1);
      reg_write(ADDR_CNT_CLEAR, 32'h10);
    end
  join
  wait_cycles(2);
  reg_expect(ADDR_CNT_DROP, 32'd1);

  // Read meeting an increment returns the old value
  wait_cycles(40);
  send_vadc(10'd0);
  fork
    begin
      wait_cycles(2);
      send_vadc(10'd0);
    end
    begin
      wait_cycles(1);
      reg_read(ADDR_CNT_DROP, data);
      if (data != 1) tb_error($sformatf("counter read meeting an increment: %0d", data));
    end
  join
  wait_cycles(2);
  reg_expect(ADDR_CNT_DROP, 32'd2);

  // Clear without an increment
  reg_write(ADDR_CNT_CLEAR, 32'h3F);
  reg_expect(ADDR_CNT_DROP, 32'd0);
endtask

// RESET
task automatic test_reset();
  logic [31:0] data;
  logic        slverr;
  do_reset();

  // Reset alone while idle, then again while the loop runs
  do_reset(7);
  start_manual(16'd8000);
  wait_cycles(600);
  do_reset(3);
  reg_expect(ADDR_CTRL, 32'h0);
  wait_cycles(40);

  // Reset in the middle of traffic: during a transfer and with the loop running
  start_manual(16'd9000);
  wait_cycles(300);
  apb.zero_wait_check = 1'b0;
  fork
    begin
      apb.apb_write(ADDR_VADC_CENTER, 32'h777);
    end
    begin
      @(posedge clk);
      #(ClockPeriod * 0.6);
      rst_n = 1'b0;
    end
  join
  wait_cycles(5);
  #(ClockPeriod / 8);
  rst_n = 1'b1;
  wait_cycles(4);
  apb.zero_wait_check = 1'b1;
  reg_expect(ADDR_VADC_CENTER, 32'hBB8);
  reg_expect(ADDR_CTRL, 32'h0);

  // An access whose setup cycle is the first cycle after reset
  @(posedge clk);
  #(ClockPeriod / 8);
  rst_n = 1'b0;
  wait_cycles(3);
  #(ClockPeriod / 8);
  rst_n = 1'b1;
  @(posedge clk);
  apb.apb_read(ADDR_ID, data, slverr);
  if (data != ID_VALUE || slverr || apb.last_waits != 0)
    tb_error($sformatf(
             "first access after reset: data %h slverr %b waits %0d", data, slverr, apb.last_waits
             ));

  // An access phase already under way when reset ends completes in the second cycle
  apb.zero_wait_check = 1'b0;
  @(posedge clk);
  #(ClockPeriod / 8);
  rst_n = 1'b0;
  @(posedge clk);
  apb.psel <= 1'b1;
  apb.penable <= 1'b0;
  apb.pwrite <= 1'b0;
  apb.paddr <= ADDR_VLIMIT;
  @(posedge clk);
  apb.penable <= 1'b1;
  wait_cycles(2);
  #(ClockPeriod / 8);
  rst_n = 1'b1;
  repeat (2) @(posedge clk);
  @(negedge clk);
  if (apb.pready !== 1'b0) tb_error("pready high in the first cycle after reset");
  @(negedge clk);
  if (apb.pready !== 1'b1 || apb.prdata !== 32'h0FA0_0000)
    tb_error($sformatf("held access after reset: pready %b prdata %h", apb.pready, apb.prdata));
  @(posedge clk);
  apb.psel <= 1'b0;
  apb.penable <= 1'b0;
  wait_cycles(3);
  apb.zero_wait_check = 1'b1;
endtask

// TARGET PORT
task automatic test_target();
  int unsigned waited;
  logic [31:0] data;
  do_reset();
  vadc_value = 10'sd0;
  vadc_auto  = 1'b1;

  // Valid held against ready while disabled: taken once the enable is set
  fork
    send_target(12'd3000, 3'd7, waited);
    begin
      wait_cycles(50);
      reg_write(ADDR_CTRL, 32'h3);
    end
  join
  if (waited < 50) tb_error("target taken while disabled");
  reg_expect(ADDR_TARGET, 32'd3000);

  // Every slew code, up and down, and a clamped code
  reg_write(ADDR_VLIMIT, (32'd3400 << 16) | 32'd2600);
  for (int code = 0; code < 8; code++) begin
    send_target(12'd3000 + 12'(8 << code), 3'(code), waited);
    wait_cycles(32 * 20);
    reg_read(ADDR_RAMP, data);
    send_target(12'd3000, 3'(code), waited);
    wait_cycles(32 * 20);
  end
  reg_write(ADDR_IRQ_EN, 32'h12);
  send_target(12'd3900, 3'd7, waited);
  wait_cycles(10);
  reg_expect(ADDR_TARGET, 32'd3400);
  reg_expect(ADDR_IRQ_STS, 32'h10, 32'h10);
  wait_cycles(32 * 40);
  reg_expect(ADDR_RAMP, 32'd3400 << 16);
  reg_expect(ADDR_IRQ_STS, 32'h12, 32'h12);

  // Back-to-back targets, valid high for several cycles in a row
  for (int i = 0; i < 6; i++) send_target(12'd2800 + 12'(i * 30), 3'(i), waited);
  wait_cycles(32 * 30);
  vadc_auto = 1'b0;
endtask

// SAMPLES: early, missing and at full scale
task automatic test_samples();
  logic [31:0] data;
  do_reset();
  reg_write(ADDR_IRQ_EN, 32'h60);
  reg_write(ADDR_OVUV, 32'h0FFF_0000);
  reg_write(ADDR_SENSE_CFG, 32'h0000_0344);  // missing after 3 slots
  reg_write(ADDR_FAULT_EN, 32'h1D);
  vadc_value = 10'sd4;
  vadc_auto  = 1'b1;
  start_manual(18'd4000);
  wait_cycles(32 * 40);
  vadc_auto = 1'b0;

  // Full scale at both ends, accepted by the loop
  wait_cycles(40);
  send_vadc(10'h1FF);
  wait_cycles(40);
  reg_expect(ADDR_IRQ_STS, 32'h20, 32'h60);
  reg_write(ADDR_IRQ_STS, 32'h20);
  send_vadc(10'h200);
  wait_cycles(5);
  reg_expect(ADDR_IRQ_STS, 32'h20, 32'h60);
  reg_write(ADDR_IRQ_STS, 32'h20);

  // Early sample: kept from the loop and counted
  wait_cycles(40);
  send_vadc(10'sd4);
  wait_cycles(10);
  send_vadc(10'sd4);
  wait_cycles(5);
  reg_expect(ADDR_IRQ_STS, 32'h40, 32'h60);
  reg_expect(ADDR_CNT_DROP, 32'd1);

  // Missing samples: no sample for more than three slots latches VMISS
  wait_cycles(32 * 5);
  reg_expect(ADDR_FAULT_STS, 32'h10);
  reg_expect(ADDR_STATUS, 32'h80, 32'hA0);

  // Samples resume; the clear restarts the loop
  vadc_auto = 1'b1;
  wait_cycles(64);
  reg_write(ADDR_FAULT_STS, 32'h10);
  wait_cycles(32 * 30);
  reg_expect(ADDR_STATUS, 32'h20, 32'hA0);

  // Averages read around their update edges, with shifts of 0 so that each
  // average is its last input
  vadc_auto = 1'b0;
  reg_write(ADDR_SENSE_CFG, 32'h0000_0000);
  for (int offset = 0; offset < 4; offset++) begin
    wait_cycles(40);
    send_vadc(10'(offset * 37));
    wait_cycles(offset);
    reg_read(ADDR_V_AVG, data);
  end
  for (int offset = 0; offset < 4; offset++) begin
    int unsigned position;
    wait_slot_cycle((model.s.slot + 1) % 16, 10);
    send_iadc(0, 8'(60 + offset * 20));
    position = (((model.s.slot + 1) % 16) * 32 + offset + 512 - 2) % 512;
    wait_slot_cycle(position / 32, position % 32);
    reg_read(ADDR_I_TOTAL_AVG, data);
  end
endtask

// FAULTS
// Starts the loop in manual mode at 16 phases with samples in range.
task automatic start_running(input int unsigned duty18);
  vadc_value = 10'sd0;
  vadc_auto  = 1'b1;
  iadc_auto  = 1'b1;
  start_manual(duty18);
  wait_cycles(32 * 40);
endtask

task automatic clear_and_restart(input logic [5:0] bits);
  reg_write(ADDR_FAULT_STS, bits);
  wait_cycles(32 * 40);
  reg_expect(ADDR_STATUS, 32'h20, 32'hA0);
endtask

task automatic test_fault_ov();
  do_reset();
  reg_write(ADDR_OVUV, (32'd3400 << 16) | 32'd0);
  start_running(18'd60000);

  // OV with the low action, held until cleared
  wait_slot_cycle(3, 17);
  send_vadc(10'sd250);
  wait_cycles(10);
  reg_expect(ADDR_FAULT_STS, 32'h01);
  wait_cycles(200);
  reg_expect(ADDR_FAULT_STS, 32'h01);
  vadc_value = 10'sd10;
  wait_cycles(40);
  clear_and_restart(6'h01);

  // OV on an early sample latches within two cycles
  wait_slot_cycle(6, 1);
  send_vadc(10'sd260);
  wait_cycles(4);
  reg_expect(ADDR_FAULT_STS, 32'h01);
  wait_cycles(64);
  clear_and_restart(6'h01);

  // Tri-state action, and a clear while the source is still active
  reg_write(ADDR_FAULT_ACT, 32'h01);
  vadc_value = 10'sd255;
  wait_cycles(64);
  reg_write(ADDR_FAULT_STS, 32'h01);
  wait_cycles(10);
  reg_expect(ADDR_FAULT_STS, 32'h01);
  vadc_value = 10'sd0;
  wait_cycles(64);
  clear_and_restart(6'h01);
endtask

task automatic test_fault_uv();
  do_reset();
  reg_write(ADDR_OVUV, (32'd3600 << 16) | 32'd2800);
  reg_write(ADDR_FAULT_EN, 32'h0F);
  start_running(18'd30000);
  wait_slot_cycle(9, 3);
  vadc_value = -10'sd150;
  wait_cycles(64);
  reg_expect(ADDR_FAULT_STS, 32'h02);
  vadc_value = 10'sd0;
  wait_cycles(64);
  clear_and_restart(6'h02);
endtask

task automatic test_fault_stage();
  do_reset();
  reg_write(ADDR_IRQ_EN, 32'h01);
  start_running(18'd120000);

  // Stage fault with the low action
  set_stage_fault(16'h0020);
  wait_cycles(3);
  set_stage_fault(16'h0000);
  wait_cycles(20);
  reg_expect(ADDR_FAULT_STS, 32'h08);
  reg_expect(ADDR_STAGE_PHASES, 32'h0020);
  if (irq !== 1'b1) tb_error("no interrupt for the stage fault");
  wait_cycles(300);
  clear_and_restart(6'h08);
  reg_write(ADDR_IRQ_STS, 32'h01);

  // Tri-state action, fault on a shed phase is still taken
  reg_write(ADDR_FAULT_ACT, 32'h08);
  set_phases(3);
  wait_cycles(32 * 20);
  set_stage_fault(16'h8000);
  wait_cycles(10);
  set_stage_fault(16'h0000);
  wait_cycles(40);
  reg_expect(ADDR_FAULT_STS, 32'h08);
  clear_and_restart(6'h08);

  // Fault while the loop is idle: found latched at enable, no phase driven
  reg_write(ADDR_CTRL, 32'h0);
  set_stage_fault(16'h0001);
  wait_cycles(4);
  set_stage_fault(16'h0000);
  wait_cycles(4);
  reg_write(ADDR_CTRL, 32'h3);
  wait_cycles(100);
  reg_expect(ADDR_STATUS, 32'h80, 32'hA0);
  clear_and_restart(6'h08);
endtask

task automatic test_fault_oc();
  do_reset();
  reg_write(ADDR_OC_CFG, (32'd3 << 16) | 32'd150);
  reg_write(ADDR_IRQ_EN, 32'h01);
  start_running(18'd100000);

  // One sample above the threshold cuts one pulse, counted
  iadc_raw[4] = 8'd200;
  wait_cycles(512 + 64);
  iadc_raw[4] = 8'd40;
  wait_cycles(512 * 3);
  reg_expect(ADDR_FAULT_STS, 32'h00);
  reg_expect(ADDR_CNT_OC_TRUNC, 32'd1);

  // Three consecutive periods latch the fault
  iadc_raw[6] = 8'd220;
  wait_cycles(512 * 4);
  reg_expect(ADDR_FAULT_STS, 32'h04);
  reg_expect(ADDR_OC_PHASES, 32'h0040);
  iadc_raw[6] = 8'd40;
  wait_cycles(512 * 2);
  clear_and_restart(6'h04);
endtask

task automatic test_fault_sense();
  do_reset();
  reg_write(ADDR_FAULT_EN, 32'h3D);
  reg_write(ADDR_SENSE_CFG, 32'h0000_0244);
  start_running(18'd50000);

  // Missing voltage samples
  vadc_auto = 1'b0;
  wait_cycles(32 * 4);
  reg_expect(ADDR_FAULT_STS, 32'h10, 32'h10);
  vadc_auto = 1'b1;
  wait_cycles(64);
  clear_and_restart(6'h10);

  // Stale current: one phase not sampled for two periods
  iadc_skip = 16'h0100;
  wait_cycles(512 * 3 + 64);
  reg_expect(ADDR_FAULT_STS, 32'h20, 32'h20);
  iadc_skip = '0;
  wait_cycles(512 + 64);
  clear_and_restart(6'h20);
endtask

// Two sources with different actions: tri-state wins. Disabling a source
// clears its latched bit.
task automatic test_fault_mixed();
  do_reset();
  reg_write(ADDR_OVUV, (32'd3400 << 16) | 32'd0);
  reg_write(ADDR_FAULT_ACT, 32'h08);
  start_running(18'd70000);

  // OV with the low action, then a stage fault with the tri-state action
  vadc_value = 10'sd250;
  wait_cycles(40);
  reg_expect(ADDR_FAULT_STS, 32'h01);
  set_stage_fault(16'h0004);
  wait_cycles(4);
  set_stage_fault(16'h0000);
  wait_cycles(4);
  if (phase_en !== 16'h0000) tb_error("tri-state action did not win over the low action");
  reg_expect(ADDR_FAULT_STS, 32'h09);

  // Clearing the stage bit leaves the low action of OV
  reg_write(ADDR_FAULT_STS, 32'h08);
  wait_cycles(4);
  if (phase_en !== 16'hFFFF || phase_pwm !== 16'h0000)
    tb_error("low action expected after the clear");

  // Disabling OV clears its bit; the loop restarts with the rail back in range
  vadc_value = 10'sd0;
  wait_cycles(40);
  reg_write(ADDR_FAULT_EN, 32'h0C);
  wait_cycles(2);
  reg_expect(ADDR_FAULT_STS, 32'h00);
  wait_cycles(32 * 30);
  reg_expect(ADDR_STATUS, 32'h20, 32'hA0);
endtask

// Event counter saturation: a voltage sample in every cycle is early in 31
// cycles out of 32, so the drop counter reaches 65535 in about 68,000 cycles.
task automatic test_counter_saturation();
  do_reset();
  vadc_value = 10'sd0;
  vadc_every_cycle = 1'b1;
  vadc_auto = 1'b1;
  wait_cycles(65535 + 65535 / 31 + 200);
  reg_expect(ADDR_CNT_DROP, 32'd65535);
  wait_cycles(100);
  reg_expect(ADDR_CNT_DROP, 32'd65535);
  reg_write(ADDR_CNT_CLEAR, 32'h10);
  reg_expect(ADDR_CNT_DROP, 32'd1, 32'hFFF0);
  vadc_auto = 1'b0;
  vadc_every_cycle = 1'b0;
endtask

// A stage fault arriving while a fine edge is pending: every phase must be
// safe at the pins and through the delay line within two cycles. The strobe
// repeats at the same place in every window of a steady command, so the fault
// is placed from one window to the next, at offsets around the strobe.
task automatic test_fault_fine_pending();
  int unsigned position;
  int offsets[6] = '{-3, -2, -1, 0, 1, 2};
  do_reset();
  start_running(18'd16000);
  foreach (offsets[i]) begin
    do @(posedge clk); while (fine_strobe !== 1'b1);
    // fine_strobe seen here belongs to the cycle that just ended
    position = (model.s.slot * 32 + model.s.cycle + 512 - 1 + 32 + offsets[i]) % 512;
    wait_slot_cycle(position / 32, position % 32);
    #(ClockPeriod / 4);
    stage_fault = 16'h0001;
    // Sampled at the next edge; safe from the cycle after the second edge on
    wait_cycles(3);
    @(negedge clk);
    #(ClockPeriod / 8);
    if (line_high_steps != 0) tb_error("delay line shows a phase high after the fault");
    #(ClockPeriod / 4);
    stage_fault = 16'h0000;
    wait_cycles(8);
    clear_and_restart(6'h08);
  end
endtask

// MODULATOR CORNER CASES IN MANUAL MODE
// Delivered on-time of every active phase over some periods, against the
// command in fine steps per period and a tolerance over the whole run.
task automatic check_share(input int unsigned duty14, input int unsigned periods,
                           input longint tolerance, input string what);
  longint on_steps[16];
  bit [15:0] active;
  longint expected;
  measure_on(periods, on_steps);
  active   = hm_active(model.s.nph);
  expected = longint'(duty14) * periods;
  for (int q = 0; q < 16; q++) begin
    if (!active[q]) continue;
    $display("%s: phase %0d on for %0d fine steps in %0d periods, command %0d", what, q,
             on_steps[q], periods, expected);
    if (on_steps[q] > expected + tolerance || on_steps[q] < expected - tolerance)
      tb_error($sformatf(
               "%s: phase %0d on for %0d fine steps in %0d periods, expected %0d",
               what,
               q,
               on_steps[q],
               periods,
               expected
               ));
  end
endtask

task automatic test_manual_steady();
  longint on_steps[16];
  longint delivered[4];
  int unsigned duties[4] = '{16372, 16376, 16380, 16384};
  do_reset();
  start_running(18'd16372);
  foreach (duties[i]) begin
    set_manual_duty(duties[i]);
    wait_cycles(512 * 2);
    measure_on(16, on_steps);
    delivered[i] = 0;
    foreach (on_steps[q]) begin
      delivered[i] += on_steps[q];
      // Every phase within one fine step of the command per period
      if (on_steps[q] > longint'(duties[i]) + 16 || on_steps[q] < longint'(duties[i]) - 16)
        tb_error(
            $sformatf(
            "duty %0d/16: phase %0d on for %0d steps over 16 periods", duties[i], q, on_steps[q]));
    end
    $display("duty %0d/16 delivered %0d fine steps over 16 periods", duties[i], delivered[i]);
    if (i > 0 && delivered[i] < delivered[i-1])
      tb_error($sformatf("delivered duty not monotonic at %0d/16", duties[i]));
  end

  // The same about d = 2048 at 8 phases
  set_phases(3);
  foreach (duties[i]) begin
    set_manual_duty(duties[i] * 2);
    wait_cycles(512 * 2);
    measure_on(16, on_steps);
    delivered[i] = 0;
    foreach (on_steps[q]) delivered[i] += on_steps[q];
    $display("8 phases: duty %0d/16 delivered %0d fine steps over 16 periods", duties[i] * 2,
             delivered[i]);
    if (i > 0 && delivered[i] < delivered[i-1])
      tb_error($sformatf("8 phases: delivered duty not monotonic at %0d/16", duties[i] * 2));
  end
  check_modulator_counters();
endtask

task automatic test_manual_boundary();
  int unsigned strobes;
  do_reset();
  start_running(18'd0);
  for (int k = 1; k < 16; k++) begin
    set_manual_duty(k * 1024 * 16);
    wait_cycles(512);
    strobes = 0;
    repeat (1024) begin
      @(posedge clk);
      if (fine_strobe === 1'b1) strobes++;
    end
    if (strobes != 0) tb_error($sformatf("k = %0d on an MSB boundary: %0d strobes", k, strobes));
  end
  check_modulator_counters();
endtask

task automatic test_manual_zero();
  do_reset();
  set_timing(6, 2, 512);
  apply_and_wait();
  start_running(18'd261600);
  repeat (5) begin
    wait_slot_cycle($urandom_range(0, 15), 0);
    set_manual_duty(0);
    wait_cycles(40);
    if ((phase_en & phase_pwm) != 0) tb_error("phases still high after a zero command");
    set_manual_duty(18'd261600);
    wait_cycles(512 + $urandom_range(0, 300));
  end
  check_modulator_counters();
endtask

task automatic test_manual_runt();
  do_reset();
  set_timing(12, 2, 512);
  apply_and_wait();
  start_running(18'd4800);
  wait_cycles(512 * 4);
  check_share(300, 64, 2 * 384, "runt at 16 phases");

  // DUTY shows the command with the carry of each position, read at every
  // cycle offset of a slot
  for (int i = 0; i < 96; i++) begin
    logic [31:0] data;
    reg_read(ADDR_DUTY, data);
    wait_cycles(i % 7);
  end
  set_phases(3);
  wait_cycles(512 * 4);
  check_share(300, 64, 2 * 384, "runt at 8 phases");
  check_modulator_counters();
endtask

// Random commands in manual mode, with the scoreboard on every cycle
task automatic test_manual_random();
  do_reset();
  start_running(18'd16000);
  repeat (120) begin
    set_manual_duty($urandom_range(0, 262143));
    wait_cycles($urandom_range(20, 400));
  end
  set_timing($urandom_range(0, 15), $urandom_range(0, 15), $urandom_range(200, 512));
  apply_and_wait();
  repeat (120) begin
    set_manual_duty($urandom_range(0, 80000));
    wait_cycles($urandom_range(20, 400));
  end
  check_modulator_counters();
endtask

// A manual duty written in the last cycle of a slot is in force from the next
// slot, like one written earlier in the slot.
task automatic test_manual_late_write();
  do_reset();
  start_running(18'd40000);
  for (int i = 0; i < 8; i++) begin
    write_in_cycle(ADDR_MANUAL_DUTY, (i % 2) ? 18'd40000 : 18'd90000, $urandom_range(0, 15), 31);
    wait_cycles(200);
    set_manual_duty((i % 2) ? 18'd60000 : 18'd20000);
    wait_cycles(200);
  end
  check_modulator_counters();
endtask

// Shedding while a trimmed fine edge is pending
task automatic test_shed_trim();
  do_reset();
  reg_write(ADDR_BALANCE, (32'd8 << BALANCE_LIMIT_LSB) | (32'd2 << BALANCE_SHIFT_LSB) | 32'd1);
  apply_and_wait();
  foreach (iadc_raw[q]) iadc_raw[q] = 8'(40 + 3 * q);
  start_running(18'd24000);
  wait_cycles(512 * 8);
  reg_write(ADDR_PHASES, 3);
  wait_slot_cycle(13, 0);
  reg_write(ADDR_APPLY, 1);
  wait_cycles(512 * 4);
  reg_write(ADDR_PHASES, 4);
  reg_write(ADDR_APPLY, 1);
  wait_cycles(512 * 4);
  check_modulator_counters();
endtask

// Overcurrent on the designated phase after its strobe, old_value the coarse fall
task automatic test_oc_designated();
  do_reset();
  reg_write(ADDR_OC_CFG, (32'd8 << 16) | 32'd150);
  iadc_offset = 40;  // never matches, samples only by hand
  start_running(18'd16000);
  repeat (8) begin
    do @(posedge clk); while (fine_strobe !== 1'b1);
    send_iadc(fine_phase, 8'd200);
    wait_cycles(600);
  end
  reg_expect(ADDR_CNT_OC_TRUNC, 32'd8, 32'hFFFF);
endtask

// Overcurrent sample while the phase is low: the next pulse is suppressed
task automatic test_oc_low();
  do_reset();
  reg_write(ADDR_OC_CFG, (32'd2 << 16) | 32'd150);
  iadc_offset = 40;
  start_running(18'd40000);
  wait_slot_cycle(8, 0);
  send_iadc(0, 8'd200);
  wait_cycles(1100);
  reg_expect(ADDR_CNT_OC_TRUNC, 32'd1);
  reg_expect(ADDR_FAULT_STS, 32'h00);
  // Two consecutive periods latch the fault
  wait_slot_cycle(8, 0);
  send_iadc(0, 8'd200);
  wait_slot_cycle(8, 0);
  send_iadc(0, 8'd200);
  wait_cycles(40);
  reg_expect(ADDR_FAULT_STS, 32'h04);
endtask

// A late apply: requested after the last window of the period began
task automatic test_late_apply();
  do_reset();
  start_running(18'd30000);
  reg_write(ADDR_PHASES, 2);
  wait_slot_cycle(15, 5);
  reg_write(ADDR_APPLY, 1);
  wait_slot_cycle(0, 2);
  reg_expect(ADDR_STATUS, 32'h0000_000C, 32'h0000_001F);
  wait_slot_cycle(0, 2);
  reg_expect(ADDR_STATUS, 32'h0000_0002, 32'h0000_001F);
  wait_cycles(512 * 2);
  check_modulator_counters();
endtask

// A command that arrives while the first rise after run waits for a window
// start, at 2 phases where the wait can last most of a 256-cycle window. A
// command at k = 1 counts one limited stretch, also when it replaces a zero
// command inside the wait, and a nonzero command at k = 0 counts none.
task automatic test_manual_start_wait();
  int unsigned starts[3] = '{12000, 3000, 0};
  do_reset();
  vadc_value = 10'sd0;
  vadc_auto  = 1'b1;
  iadc_auto  = 1'b1;
  set_phases(1);
  foreach (starts[i]) begin
    reg_write(ADDR_MANUAL_DUTY, 16 * starts[i]);
    write_in_cycle(ADDR_CTRL, 32'h3, 8 * (i % 2), 3);
    if (starts[i] == 0) begin
      wait_cycles(40);
      set_manual_duty(16 * 12000);
    end
    wait_cycles(512 * 2);
    check_modulator_counters();
    reg_write(ADDR_CTRL, 32'h0);
    wait_cycles(100);
  end
endtask

// FINE FALLS AT K = N-1
// Commands at k = N-1 with fine codes, at min_off 0 and 2: the designated
// fall becomes the tail and strobes in the window after its own, also in
// window 0 for the tail of the last window. Per-phase on-time with zero trim
// is the command clipped to the duty limit. A period of balance trims follows
// at each min_off, and a shed and add back end the test.
task automatic run_top_tail(input int unsigned phases_code, input int unsigned duties[8]);
  int unsigned n;
  int unsigned low;
  int unsigned limit14;
  int unsigned expected;
  int unsigned min_offs[2] = '{0, 2};
  int unsigned tails_before;
  int unsigned wrapped_before;
  string what;
  n   = 1 << phases_code;
  low = (n - 1) * 32 * 32 * (16 / n) + 1;
  do_reset();
  foreach (iadc_raw[q]) iadc_raw[q] = 8'(40 + 3 * q);
  start_running(16 * low);
  set_phases(phases_code);
  tails_before   = tail_strobes;
  wrapped_before = tail_strobes_wrapped;
  foreach (min_offs[m]) begin
    set_timing(2, min_offs[m], 512);
    reg_write(ADDR_BALANCE, 32'd0);
    apply_and_wait();
    limit14 = hm_duty_limit(512, min_offs[m]) >> 4;

    // Zero trim
    foreach (duties[i]) begin
      expected = (duties[i] > limit14) ? limit14 : duties[i];
      set_manual_duty(16 * duties[i]);
      wait_cycles(512 * 2);
      what = $sformatf("%0d phases, min_off %0d, command %0d", n, min_offs[m], duties[i]);
      check_share(expected, 2, 1, what);
    end

    // A period of trims on each command
    reg_write(ADDR_BALANCE, (32'd8 << BALANCE_LIMIT_LSB) | (32'd2 << BALANCE_SHIFT_LSB) | 32'd1);
    apply_and_wait();
    wait_cycles(512 * 2);
    foreach (duties[i]) begin
      set_manual_duty(16 * duties[i]);
      wait_cycles(512 + $urandom_range(0, 63));
    end
  end

  // Shed and add back with trims on, so the last designated fall before each
  // apply is committed at the window end and its strobe meets the new count
  set_phases(phases_code - 1);
  wait_cycles(512 * 2);
  set_phases(phases_code);
  wait_cycles(512 * 2);

  $display("%0d phases: %0d tail strobes, %0d of them in window 0", n, tail_strobes - tails_before,
           tail_strobes_wrapped - wrapped_before);
  if (tail_strobes == tails_before || tail_strobes_wrapped == wrapped_before)
    tb_error($sformatf("%0d phases: no tail strobe, or none in window 0", n));
  check_modulator_counters();
endtask

task automatic test_top_tail16();
  run_top_tail(4, '{15361, 15391, 15400, 15743, 16000, 16127, 16319, 16383});
endtask

task automatic test_top_tail8();
  run_top_tail(3, '{14337, 14367, 14800, 15391, 15999, 16287, 16319, 16383});
endtask

// COMMAND WALKS ACROSS A BOUNDARY OF K
// The command moves every slot, by up to `spread` fine steps about `center`
// or, with `across`, alternately below and above `center`. Commands come either
// from MANUAL_DUTY, written at a random cycle of each slot, or from voltage
// samples at random cycles with the loop on its proportional term alone.
function automatic int unsigned walk_command(input int unsigned center, input int unsigned spread,
                                             input bit across, input int unsigned index);
  if (!across) return center - spread + $urandom_range(0, 2 * spread);
  if (index % 2 == 0) return center - 1 - $urandom_range(0, spread - 1);
  return center + $urandom_range(0, spread - 1);
endfunction

// Bank 1 with kp = 0.5 and no integral or derivative term. With the load line
// off, the target equal to VADC_CENTER and the integrator loaded by the last
// manual duty D, a sample s gives exactly the 18-bit duty D - 16 s, so the
// command moves by one fine step per ADC LSB.
task automatic load_proportional_bank();
  reg_write(ADDR_KP1, 32'd512);
  reg_write(ADDR_KI1, 32'd0);
  reg_write(ADDR_KD1, 32'd0);
  reg_write(ADDR_DFILT1, 32'd0);
  reg_write(ADDR_BANK, 32'd1);
  apply_and_wait();
endtask

task automatic start_walk(input int unsigned center, input bit from_samples);
  int unsigned waited;
  start_running(16 * center);
  send_target(12'd3000, 3'd7, waited);
  wait_cycles(512);
  command_changes.delete();
  follow_command(center, 0);
  command_from_samples = from_samples;
  command_sample_accepted = -longint'(PeriodCycles);
  command_sample_base = center;
  command_follow_on = 1'b1;
  if (from_samples) begin
    reg_write(ADDR_CTRL, 32'h1);
    wait_cycles(64);
  end
endtask

task automatic run_walk(input int unsigned center, input int unsigned spread, input bit across,
                        input int unsigned periods);
  longint unsigned stop;
  int unsigned index = 0;
  stop = cycle_count + periods * PeriodCycles;
  if (command_from_samples) begin
    vadc_auto = 1'b0;
    while (cycle_count < stop) begin
      send_vadc(10'(int'(command_sample_base) - int'(walk_command(center, spread, across, index++
                ))));
      wait_cycles(SlotCycles - 1 + $urandom_range(0, 15));
    end
    wait_cycles(SlotCycles);
    vadc_value = 10'sd0;
    vadc_auto  = 1'b1;
  end else begin
    while (cycle_count < stop) begin
      do @(posedge clk); while (model.s.cycle != 0);
      wait_cycles($urandom_range(0, 27));
      reg_write(ADDR_MANUAL_DUTY, 16 * walk_command(center, spread, across, index++));
    end
    set_manual_duty(16 * center);
  end
  wait_cycles(2 * SlotCycles);
endtask

// Trims held at their limit of 8 fine steps: phases at odd rotation positions
// read more current than the others, so their integrators run to -8 and the
// rest to +8, and the dither then gives exactly the limit every period. TRIMp
// is read to confirm it before the audit relies on it.
task automatic hold_trims(input int unsigned nph);
  int unsigned depth;
  logic [31:0] value;
  bit settled;
  depth = 4 - nph;
  foreach (iadc_raw[q]) iadc_raw[q] = ((q >> depth) % 2) ? 8'd52 : 8'd40;
  reg_write(ADDR_BALANCE, (32'd8 << BALANCE_LIMIT_LSB) | (32'd2 << BALANCE_SHIFT_LSB) | 32'd1);
  apply_and_wait();
  for (int attempt = 0; attempt < 32; attempt++) begin
    wait_cycles(4 * PeriodCycles);
    settled = 1'b1;
    foreach (audit_trim[q]) begin
      audit_trim[q] = ((q >> depth) << depth != q) ? 0 : ((q >> depth) % 2) ? -8 : 8;
      if (audit_trim[q] == 0) continue;
      reg_read(ADDR_TRIM0 + 12'(4 * q), value);
      if (value != 32'(audit_trim[q] * 256)) settled = 1'b0;
    end
    if (settled) break;
  end
  if (!settled) tb_error("trims did not reach their limits");
  wait_cycles(PeriodCycles);
endtask

// +walk_nph (4 or 3), +walk_center, +walk_spread, +walk_cross, +walk_samples,
// +walk_periods, +walk_zero_trim. Each walk runs at min_off 0 and 8, with
// min_on 2.
task automatic test_walk();
  int unsigned nph = 4;
  int unsigned center = 1019;
  int unsigned spread = 8;
  int unsigned periods = 64;
  int unsigned min_offs[2] = '{0, 8};
  bit across;
  bit from_samples;
  logic [31:0] clips;
  string what;
  void'($value$plusargs("walk_nph=%d", nph));
  void'($value$plusargs("walk_center=%d", center));
  void'($value$plusargs("walk_spread=%d", spread));
  void'($value$plusargs("walk_periods=%d", periods));
  across = $test$plusargs("walk_cross");
  from_samples = $test$plusargs("walk_samples");
  do_reset();
  reg_write(ADDR_PHASES, nph);
  if (from_samples) load_proportional_bank();
  else apply_and_wait();
  start_walk(center, from_samples);
  if (!$test$plusargs("walk_zero_trim")) hold_trims(nph);
  foreach (min_offs[m]) begin
    set_timing(2, min_offs[m], 512);
    apply_and_wait();
    wait_cycles(2 * PeriodCycles);
    what = $sformatf(
        "%0d phases, %s %0d, min_off %0d, %s, trims %s",
        1 << nph,
        across ? "across" : "about",
        center,
        min_offs[m],
        from_samples ? "voltage samples" : "MANUAL_DUTY",
        $test$plusargs(
            "walk_zero_trim"
        ) ? "zero" : "+8 and -8"
    );
    reg_read(ADDR_CNT_CLIP, clips);
    start_pulse_audit();
    run_walk(center, spread, across, periods);
    finish_pulse_audit(clips, what);
  end
  command_follow_on = 1'b0;
  check_modulator_counters();
endtask

// FRACTIONAL DUTIES FROM THE LOOP
// Bank 1 with kp = 1/16 turns a sample s into the 18-bit duty D - s, so the
// duties carry residues, and one sample a slot at a random cycle makes the
// duty arrive anywhere in a window, also between a judgement and the residue
// step. Commands stay within +res_spread fine steps of +res_center, and a
// spread above 18 would take the rail past the overvoltage threshold. The pins
// and the fine port are compared with the model in every cycle.
task automatic test_residue_walk();
  int unsigned nph = 4;
  int unsigned center = 2048;
  int unsigned spread = 16;
  int unsigned periods = 48;
  longint unsigned stop;
  void'($value$plusargs("res_nph=%d", nph));
  void'($value$plusargs("res_center=%d", center));
  void'($value$plusargs("res_spread=%d", spread));
  void'($value$plusargs("res_periods=%d", periods));
  do_reset();
  reg_write(ADDR_PHASES, nph);
  reg_write(ADDR_KP1, 32'd32);
  reg_write(ADDR_KI1, 32'd0);
  reg_write(ADDR_KD1, 32'd0);
  reg_write(ADDR_DFILT1, 32'd0);
  reg_write(ADDR_BANK, 32'd1);
  apply_and_wait();
  start_walk(center, 1'b1);
  command_follow_on = 1'b0;

  vadc_auto = 1'b0;
  stop = cycle_count + periods * PeriodCycles;
  while (cycle_count < stop) begin
    send_vadc(10'($urandom_range(0, 32 * spread) - 16 * spread));
    wait_cycles(SlotCycles + $urandom_range(0, SlotCycles - 1));
  end
  vadc_value = 10'sd0;
  vadc_auto  = 1'b1;
  wait_cycles(2 * SlotCycles);
  reg_expect(ADDR_FAULT_STS, 32'h0);
  check_modulator_counters();
endtask

// A command that leaves k >= 1 for k = 0 and comes back while the first rise
// after run waits for a window start, at 4 and 2 phases. Run rises in cycle 3
// of slot 0 and the commands change in the slots after, so every change lands
// inside the wait. CNT_LIMIT is compared with the model after each start.
task automatic test_start_wait_dither();
  int unsigned sequences[4][4] = '{'{1, 0, 1, 1}, '{1, 2, 1, 1}, '{1, 0, 1, 0}, '{0, 1, 0, 1}};
  int unsigned phase_codes[2] = '{2, 1};
  int unsigned duty[3];
  int unsigned depth;
  do_reset();
  vadc_value = 10'sd0;
  vadc_auto  = 1'b1;
  iadc_auto  = 1'b1;
  foreach (phase_codes[c]) begin
    set_phases(phase_codes[c]);
    depth   = 4 - phase_codes[c];
    duty[0] = (1 << (10 + depth)) / 4;  // k = 0, normal mode
    duty[1] = (1 << (10 + depth)) + 100;  // k = 1
    duty[2] = 0;
    foreach (sequences[i]) begin
      reg_write(ADDR_MANUAL_DUTY, 16 * duty[sequences[i][0]]);
      write_in_cycle(ADDR_CTRL, 32'h3, 0, 3);
      for (int step = 1; step < 4; step++) begin
        wait_slot_cycle(step % 16, 12);
        reg_write(ADDR_MANUAL_DUTY, 16 * duty[sequences[i][step]]);
      end
      wait_cycles(512 * 2);
      check_modulator_counters();
      reg_write(ADDR_CTRL, 32'h0);
      wait_cycles(100);
    end
  end
endtask

// A head committed at k = 0 with an extended fall at x = 0 and a code, and a
// command at k = 1 in the very next cycle, which makes that phase the edge
// phase of a cycle in which its fall is already committed. A voltage sample
// comes in cycle 24 of every slot, so every command reaches hm_lsb in cycle
// 31. The last slot of each window brings 1 above the boundary of k = 1, the
// others 3 below it, and at 16 phases, where a window is one slot, the odd
// slots bring the first and the even ones the second. With the trims held at
// +8 and -8, the heads with +8 commit in the second last cycle of the window
// with code 5. Every pulse is
// audited as in the walk tests, and the pins, the port and CNT_CLIP are
// compared with the model. +meet_nph sets the phase count (4, 3 or 2).
task automatic test_strobe_meet();
  int unsigned nph = 4;
  int unsigned min_offs[2] = '{0, 8};
  int unsigned boundary;
  int unsigned window_slots;
  int unsigned duty;
  longint unsigned stop;
  logic [31:0] clips;
  string what;
  void'($value$plusargs("meet_nph=%d", nph));
  window_slots = 1 << (4 - nph);
  boundary = 1 << (14 - nph);
  do_reset();
  reg_write(ADDR_PHASES, nph);
  load_proportional_bank();
  start_walk(boundary - 3, 1'b1);
  hold_trims(nph);
  foreach (min_offs[m]) begin
    set_timing(2, min_offs[m], 512);
    apply_and_wait();
    wait_cycles(2 * PeriodCycles);
    what = $sformatf("%0d phases, min_off %0d, k = 1 in the cycle after a head commit", 1 << nph,
                     min_offs[m]);
    reg_read(ADDR_CNT_CLIP, clips);
    start_pulse_audit();
    vadc_auto = 1'b0;
    stop = cycle_count + 32 * PeriodCycles;
    while (cycle_count < stop) begin
      do @(posedge clk); while (model.s.cycle != 23);
      if (window_slots == 1) duty = (model.s.slot % 2 == 1) ? boundary + 1 : boundary - 3;
      else duty = (model.s.slot % window_slots == window_slots - 1) ? boundary + 1 : boundary - 3;
      send_vadc(10'(int'(command_sample_base) - int'(duty)));
    end
    vadc_value = 10'sd0;
    vadc_auto  = 1'b1;
    wait_cycles(2 * SlotCycles);
    finish_pulse_audit(clips, what);
  end
  command_follow_on = 1'b0;
  check_modulator_counters();
endtask

// CLOSED LOOP: boost and a voltage step during it
task automatic test_boost_step();
  int unsigned waited;
  do_reset();
  reg_write(ADDR_KP1, 32'd2560);
  reg_write(ADDR_KI1, 32'd655);
  reg_write(ADDR_KD1, 32'd9600);
  reg_write(ADDR_DFILT1, 32'd3);
  reg_write(ADDR_BANK, 1);
  apply_and_wait();
  reg_write(ADDR_BOOST_CFG, 32'd40);
  reg_write(ADDR_BOOST_TIME, (32'd200 << 16) | 32'd96);
  reg_write(ADDR_IRQ_EN, 32'h04);
  vadc_value = 10'sd0;
  vadc_auto  = 1'b1;
  iadc_auto  = 1'b1;
  reg_write(ADDR_CTRL, 32'h1);
  send_target(12'd3000, 3'd4, waited);
  wait_cycles(512 * 2);

  // Undershoot of 60 mV starts a boost; a target step arrives during it
  vadc_value = -10'sd120;
  do @(posedge clk); while (!model.s.boost);
  send_target(12'd3020, 3'd6, waited);
  vadc_value = 10'sd10;
  wait_cycles(512 * 3);
  reg_expect(ADDR_CNT_BOOST, 32'd1);
  reg_expect(ADDR_TARGET, 32'd3020);
endtask

// Closed loop held below its target, a stage fault, and the restart after the
// clear: ramp from the sensed rail, integrator cleared, first rise at a window
// start, and no jump to the duty the loop had before the fault.
task automatic test_fault_restart_loop();
  int unsigned waited;
  int unsigned most_high;
  do_reset();
  reg_write(ADDR_KP1, 32'd2560);
  reg_write(ADDR_KI1, 32'd655);
  reg_write(ADDR_KD1, 32'd960);
  reg_write(ADDR_DFILT1, 32'd7);
  reg_write(ADDR_BANK, 1);
  apply_and_wait();
  vadc_value = -10'sd200;
  vadc_auto  = 1'b1;
  iadc_auto  = 1'b1;
  reg_write(ADDR_CTRL, 32'h1);
  send_target(12'd3000, 3'd7, waited);
  wait_cycles(512 * 4);

  set_stage_fault(16'h0100);
  wait_cycles(4);
  set_stage_fault(16'h0000);
  wait_cycles(512 * 2);
  reg_expect(ADDR_STATUS, 32'h80, 32'hA0);
  reg_write(ADDR_FAULT_STS, 32'h08);

  // First slot after the restart
  most_high = 0;
  repeat (64) begin
    @(negedge clk);
    if ($countones(phase_en & phase_pwm) > most_high) most_high = $countones(phase_en & phase_pwm);
  end
  if (most_high > 2) tb_error($sformatf("%0d phases high right after the restart", most_high));
  reg_expect(ADDR_RAMP, 32'h8000_0000, 32'h8000_0000);
  wait_cycles(512 * 2);
endtask

// Random traffic from a random start state: registers, commands and samples
task automatic test_random_traffic();
  logic [31:0] data;
  logic [11:0] addr;
  do_reset();
  start_running(18'd20000);
  repeat (300) begin
    case ($urandom_range(
        0, 5
    ))
      0: set_manual_duty($urandom_range(0, 120000));
      1: begin
        addr = MappedAddresses[$urandom_range(0, $size(MappedAddresses)-1)];
        reg_read(addr, data);
      end
      2: begin
        addr = PlainRwAddresses[$urandom_range(0, $size(PlainRwAddresses)-1)];
        // PSLVERR of a locked coefficient is checked by the scoreboard
        // The maximum on-time stays above the minimum on-time, a case that
        // this test does not cover.
        if (addr == ADDR_TIMING)
          apb.apb_write(addr, ($urandom_range(32, 512) << TIMING_MAX_ON_LSB) | ($urandom_range(0, 31
                        ) << TIMING_MIN_OFF_LSB) | $urandom_range(0, 31));
        else if (addr == ADDR_OVUV) apb.apb_write(addr, (32'd3600 << 16) | 32'd0);
        else if (addr == ADDR_VADC_CENTER) apb.apb_write(addr, 32'd3000);
        else apb.apb_write(addr, $urandom, 4'($urandom));
      end
      3: reg_write(ADDR_APPLY, 1);
      4: iadc_raw[$urandom_range(0, 15)] = 8'($urandom_range(10, 120));
      default: wait_cycles($urandom_range(1, 200));
    endcase
  end
  check_modulator_counters();
endtask

// Closed loop through a shed to 8 phases, a stage fault with its clear and
// restart, and the add back to 16. It drives and reads ports only, so it also
// runs on the synthesized netlist.
task automatic watch_phases(input int unsigned cycles, output logic [15:0] driven_high,
                            output logic [15:0] enabled);
  driven_high = '0;
  enabled = '0;
  repeat (cycles) begin
    @(negedge clk);
    driven_high |= phase_en & phase_pwm;
    enabled |= phase_en;
  end
endtask

task automatic test_loop_shed_fault();
  int unsigned waited;
  logic [15:0] driven_high;
  logic [15:0] enabled;
  do_reset();
  reg_write(ADDR_KP1, 32'd2560);
  reg_write(ADDR_KI1, 32'd655);
  reg_write(ADDR_KD1, 32'd960);
  reg_write(ADDR_DFILT1, 32'd7);
  reg_write(ADDR_BANK, 1);
  apply_and_wait();
  foreach (iadc_raw[q]) iadc_raw[q] = 8'(40 + 2 * q);
  vadc_value = -10'sd40;
  vadc_auto  = 1'b1;
  iadc_auto  = 1'b1;
  reg_write(ADDR_CTRL, 32'h1);
  send_target(12'd3000, 3'd7, waited);
  wait_cycles(512 * 3);
  vadc_value = -10'sd30;
  watch_phases(512 * 2, driven_high, enabled);
  if (driven_high != 16'hFFFF) tb_error($sformatf("loop at 16 phases drove %h high", driven_high));

  // SHED TO 8
  set_phases(3);
  vadc_value = -10'sd20;
  wait_cycles(512);
  watch_phases(512 * 2, driven_high, enabled);
  if ($countones(enabled) != 8 || driven_high != enabled)
    tb_error($sformatf("loop at 8 phases drove %h high and enabled %h", driven_high, enabled));

  // FAULT, CLEAR AND RESTART
  set_stage_fault(16'h0004);
  wait_cycles(4);
  set_stage_fault(16'h0000);
  watch_phases(512, driven_high, enabled);
  if (driven_high != '0) tb_error($sformatf("phases %h high after the stage fault", driven_high));
  reg_expect(ADDR_FAULT_STS, 32'h08, 32'h08);
  reg_write(ADDR_FAULT_STS, 32'h08);
  wait_cycles(512 * 2);

  // ADD BACK TO 16
  set_phases(4);
  vadc_value = -10'sd40;
  wait_cycles(512);
  watch_phases(512 * 2, driven_high, enabled);
  if (driven_high != 16'hFFFF)
    tb_error($sformatf("loop back at 16 phases drove %h high", driven_high));
endtask

// LIMIT EVENTS AT THE MAXIMUM ON-TIME
// MAX_ON 496 with the command at the duty limit of 15872 (496 x 32) puts
// every phase at k = N-1 with an on-time of exactly MAX_ON at 16, 8, 4 and 2
// phases. Nothing is limited, so CNT_LIMIT and IRQ_STS.CMD_LIMIT stay still
// once the count is settled, and every phase delivers 15872 fine steps a period.
task automatic test_limit_at_max_on();
  int unsigned phase_codes[4] = '{4, 3, 2, 1};
  int unsigned duty14;
  logic [31:0] limits_before;
  logic [31:0] limits_after;
  logic [31:0] status;
  string what;
  do_reset();
  set_timing(2, 2, 496);
  apply_and_wait();
  duty14 = hm_duty_limit(496, 2) >> 4;
  if (duty14 != 496 * 32) tb_error($sformatf("duty limit %0d, expected %0d", duty14, 496 * 32));
  start_running(16 * duty14);
  foreach (phase_codes[i]) begin
    set_phases(phase_codes[i]);
    wait_cycles(2 * PeriodCycles);
    what = $sformatf("%0d phases, MAX_ON 496, command %0d", 1 << phase_codes[i], duty14);
    reg_write(ADDR_IRQ_STS, 32'h80);
    reg_read(ADDR_CNT_LIMIT, limits_before);
    check_share(duty14, 4, 4, what);
    reg_read(ADDR_CNT_LIMIT, limits_after);
    reg_read(ADDR_IRQ_STS, status);
    $display("%s: CNT_LIMIT from %0d to %0d, IRQ_STS 0x%02h", what, limits_before, limits_after,
             status);
    if (limits_after != limits_before)
      tb_error($sformatf("%s: CNT_LIMIT rose by %0d over four periods with nothing limited", what,
                         limits_after - limits_before));
    if (status[7]) tb_error($sformatf("%s: IRQ_STS.CMD_LIMIT set with nothing limited", what));
  end
  check_modulator_counters();
endtask

// CONSTANT DUTY ACROSS A BOUNDARY OF K
// A constant MANUAL_DUTY of half a fine step below a boundary of k above k = 1
// makes the requantizer alternate the two commands on either side of it. Every
// pulse must last one of them within a fine step or be a counted clip, every
// phase pulses once a rotation, and the period total is the duty within one
// fine step a period. +const_nph (4 or 3) and +const_boundary set the case.
task automatic test_cross_constant();
  int unsigned nph = 4;
  int unsigned boundary = 2048;
  int unsigned periods = 8;
  int unsigned duty18;
  longint on_steps[16];
  longint total;
  longint expected;
  longint tolerance;
  logic [31:0] clips;
  string what;
  void'($value$plusargs("const_nph=%d", nph));
  void'($value$plusargs("const_boundary=%d", boundary));
  duty18 = 16 * boundary - 8;
  do_reset();
  set_phases(nph);
  start_running(duty18);
  wait_cycles(2 * PeriodCycles);
  what = $sformatf("%0d phases, MANUAL_DUTY %0d (%0d.5)", 1 << nph, duty18, boundary - 1);

  // The audit takes the lower command, so both commands lie within a fine step
  command_changes.delete();
  follow_command(boundary - 1, 0);
  command_from_samples = 1'b0;
  command_follow_on = 1'b1;
  reg_read(ADDR_CNT_CLIP, clips);
  start_pulse_audit();
  measure_on(periods, on_steps);
  finish_pulse_audit(clips, what);
  command_follow_on = 1'b0;

  total = 0;
  foreach (on_steps[q]) total += on_steps[q];
  expected = longint'(duty18) * (1 << nph) * periods / 16;
  tolerance = periods;
  $display("%s: %0d fine steps over %0d periods, duty %0d", what, total, periods, expected);
  if (total > expected + tolerance || total < expected - tolerance)
    tb_error($sformatf("%s: %0d fine steps over %0d periods, expected %0d within %0d", what,
                       total, periods, expected, tolerance));
  check_modulator_counters();
endtask

// CONSTANT DUTY FROM EVERY START
// The loop is started on a constant MANUAL_DUTY at +const_starts points spread
// over a window (every cycle of a slot at 16 phases with 32 starts), each in
// another window of the period. Two periods are left to settle and the next
// two are measured through the delay line. In each of them the phases together
// must deliver N x duty/16 within one fine step, or with +const_phase every
// active phase must be on for the command within one fine step.
task automatic measure_periods(input int unsigned periods, ref longint on_steps[][16]);
  longint start[16];
  wait_period_start();
  for (int i = 0; i < periods; i++) begin
    foreach (start[q]) start[q] = line_on_total[q];
    repeat (PeriodCycles) @(posedge clk);
    foreach (start[q]) on_steps[i][q] = line_on_total[q] - start[q];
  end
endtask

task automatic test_constant_starts();
  int unsigned nph = 4;
  int unsigned duty18 = 32760;
  int unsigned starts = 32;
  bit each_phase;
  int unsigned periods = 2;
  int unsigned window_cycles;
  int unsigned windows;
  int unsigned position;
  int unsigned slot;
  int unsigned cycle;
  bit [15:0] active;
  longint on_steps[][16];
  longint total;
  longint expected;
  int unsigned misses;
  logic [31:0] clips;
  string what;
  void'($value$plusargs("const_nph=%d", nph));
  void'($value$plusargs("const_duty=%d", duty18));
  void'($value$plusargs("const_starts=%d", starts));
  each_phase = $test$plusargs("const_phase");
  window_cycles = SlotCycles << (4 - nph);
  windows = NumPhases >> (4 - nph);
  on_steps = new[periods];
  misses = 0;

  do_reset();
  set_phases(nph);
  active = hm_active(nph);
  reg_write(ADDR_MANUAL_DUTY, duty18);
  command_changes.delete();
  follow_command(duty18 >> 4, 0);
  command_from_samples = 1'b0;
  command_follow_on = 1'b1;

  for (int i = 0; i < starts; i++) begin
    position = (i * window_cycles) / starts + (i % windows) * window_cycles;
    slot = position / SlotCycles;
    cycle = position % SlotCycles;
    what = $sformatf("%0d phases, MANUAL_DUTY %0d, enabled in cycle %0d of slot %0d", 1 << nph,
                     duty18, cycle, slot);
    reg_write(ADDR_CTRL, 32'h0);
    write_in_cycle(ADDR_CTRL, 32'h3, slot, cycle);
    wait_cycles(2 * PeriodCycles);

    reg_read(ADDR_CNT_CLIP, clips);
    start_pulse_audit();
    measure_periods(periods, on_steps);
    finish_pulse_audit(clips, what);

    // Expected on-time from the duty alone
    for (int j = 0; j < periods; j++) begin
      total = 0;
      foreach (active[q]) if (active[q]) total += on_steps[j][q];
      if (!each_phase) begin
        expected = longint'(duty18) * (1 << nph) / 16;
        if (total > expected + 1 || total < expected - 1) begin
          misses++;
          tb_error($sformatf("%s: %0d fine steps in period %0d, expected %0d within 1", what,
                             total, j, expected));
        end
      end else begin
        expected = duty18 / 16;
        foreach (active[q]) begin
          if (!active[q]) continue;
          if (on_steps[j][q] > expected + 1 || on_steps[j][q] < expected - 1) begin
            misses++;
            tb_error($sformatf("%s: phase %0d on for %0d fine steps in period %0d, expected %0d",
                               what, q, on_steps[j][q], j, expected));
          end
        end
      end
      $display("%s: period %0d, %0d fine steps in all", what, j, total);
    end
  end
  command_follow_on = 1'b0;
  $display("%0d starts, %0d on-times off the duty", starts, misses);
  check_modulator_counters();
endtask

// RUNT CARRY
// Expected windows of one carry slot for a steady requantized input, from
// every carry at 0, by the rules of the runt carry: the command with its
// carry clamped to the duty limit, or for a runt input to one fine step below
// k = 1, a runt skipped below P/2 and pulsed for exactly P from P/2, and a
// normal window delivering its command up to the maximum on-time.
typedef struct {
  int unsigned command;
  bit runt;
  int unsigned pulse;
} runt_window_t;

function automatic void runt_windows(input int unsigned base, input int unsigned pulse,
                                     input int unsigned limit, input int unsigned max_fall,
                                     input int unsigned window_cycles,
                                     ref runt_window_t windows[]);
  int carry = 0;
  int served;
  int adjust;
  int unsigned clipped;
  int unsigned top;
  clipped = (base < limit) ? base : limit;
  top = limit;
  if (clipped < pulse && 32 * window_cycles - 1 < top) top = 32 * window_cycles - 1;
  foreach (windows[i]) begin
    windows[i].command = hm_clamp(longint'(clipped) + carry, 0, top);
    served = int'(windows[i].command) - int'(clipped);
    windows[i].runt = windows[i].command > 0 && windows[i].command < pulse;
    adjust = 0;
    if (windows[i].runt) begin
      windows[i].pulse = (windows[i].command >= pulse / 2) ? pulse : 0;
      adjust = int'(windows[i].pulse) - int'(windows[i].command);
    end else begin
      windows[i].pulse = (windows[i].command < max_fall) ? windows[i].command : max_fall;
    end
    carry = carry - served - adjust;
  end
endfunction

// 4 phases with MAX_ON 8 below MIN_ON 13, so P = 256, and a runt command of
// 189 from the start of the loop. The loop starts inside window 3, so every
// carry slot (0, 4, 8 and 12) has its first window in the next period, and
// the window of period j is the slot's window j. Each window's pulse belongs
// to the head, the phase one position after the slot.
task automatic test_runt_max_on();
  int unsigned periods = 24;
  int unsigned pulse;
  int unsigned limit;
  runt_window_t windows[];
  longint on_steps[16];
  longint expected_on;
  logic [31:0] runts_before;
  logic [31:0] clips_before;
  logic [31:0] runts;
  logic [31:0] clips;
  logic [31:0] duty;
  int unsigned expected_runts;
  do_reset();
  set_timing(13, 2, 8);
  reg_write(ADDR_PHASES, 2);
  apply_and_wait();
  pulse = hm_min_pulse(13, 8);
  limit = hm_duty_limit(8, 2) >> 4;
  windows = new[periods + 1];
  runt_windows(189, pulse, limit, 8 * 32, 4 * SlotCycles, windows);
  for (int i = 0; i < 6; i++)
    $display("runt window %0d: command %0d, %s, pulse %0d", i, windows[i].command,
             windows[i].runt ? "runt" : "normal", windows[i].pulse);
  vadc_value = 10'sd0;
  vadc_auto  = 1'b1;
  iadc_auto  = 1'b1;
  reg_write(ADDR_MANUAL_DUTY, 16 * 189);
  reg_read(ADDR_CNT_RUNT, runts_before);
  reg_read(ADDR_CNT_CLIP, clips_before);
  write_in_cycle(ADDR_CTRL, 32'h3, 13, 8);

  // DUTY in the second slot of the first window of each period, and the on-time
  fork
    measure_on(periods, on_steps);
    for (int j = 0; j < 6; j++) begin
      wait_slot_cycle(5, 0);
      reg_read(ADDR_DUTY, duty);
      if (duty != windows[j].command)
        tb_error($sformatf("period %0d: DUTY reads %0d in slot 5, expected %0d", j, duty,
                           windows[j].command));
    end
  join
  wait_slot_cycle(2, 0);
  reg_read(ADDR_CNT_RUNT, runts);
  reg_read(ADDR_CNT_CLIP, clips);

  // Windows 0 to periods-1 of every slot and window `periods` of slot 0
  expected_runts = windows[periods].runt;
  expected_on = 0;
  for (int j = 0; j < periods; j++) begin
    expected_runts += 4 * windows[j].runt;
    expected_on += windows[j].pulse;
  end
  $display("runt at 4 phases: CNT_RUNT +%0d (expected %0d), CNT_CLIP +%0d", runts - runts_before,
           expected_runts, clips - clips_before);
  if (runts - runts_before != expected_runts)
    tb_error($sformatf("CNT_RUNT rose by %0d, expected %0d", runts - runts_before,
                       expected_runts));
  if (clips != clips_before) tb_error($sformatf("CNT_CLIP rose by %0d", clips - clips_before));
  for (int q = 0; q < 16; q += 4) begin
    $display("phase %0d on for %0d fine steps in %0d periods, expected %0d (command 189)", q,
             on_steps[q], periods, expected_on);
    if (on_steps[q] > expected_on + 1 || on_steps[q] < expected_on - 1)
      tb_error($sformatf("phase %0d on for %0d fine steps in %0d periods, expected %0d", q,
                         on_steps[q], periods, expected_on));
  end
  check_modulator_counters();
endtask

// 16 phases, MIN_ON 31 (P = 992), command 754 from the start of the loop.
// Each slot runs 754, 516 and 278 (skipped), and the carry of 278 then takes
// the input to 1032, across the boundary of k = 1. No judged window may get a
// second pulse, and over whole periods the phases deliver 16 x 754 a period,
// within one minimum pulse per carry slot. The count is checked against the
// command with its carry, which the manual duty alone does not show.
task automatic test_runt_settled_step();
  int unsigned periods = 32;
  longint on_steps[16];
  longint total;
  longint expected;
  longint tolerance;
  int unsigned pulses[16];
  int unsigned most;
  do_reset();
  set_timing(31, 2, 512);
  apply_and_wait();
  vadc_value = 10'sd0;
  vadc_auto  = 1'b1;
  iadc_auto  = 1'b1;
  reg_write(ADDR_MANUAL_DUTY, 16 * 754);
  check_command_on = 1'b0;
  write_in_cycle(ADDR_CTRL, 32'h3, 13, 8);
  foreach (pulses[q]) pulses[q] = 0;
  fork
    measure_on(periods, on_steps);
    begin
      wait_period_start();
      repeat (periods * PeriodCycles) begin
        @(negedge clk);
        for (int q = 0; q < 16; q++) if (line_fall[q]) pulses[q]++;
      end
    end
  join
  total = 0;
  most = 0;
  foreach (on_steps[q]) begin
    total += on_steps[q];
    if (pulses[q] > most) most = pulses[q];
  end
  expected = 16 * 754 * periods;
  tolerance = 16 * hm_min_pulse(31, 512);
  $display("runt 754 at 16 phases: %0d fine steps over %0d periods, expected %0d, at most %0d pulses of a phase",
           total, periods, expected, most);
  if (total > expected + tolerance || total < expected - tolerance)
    tb_error($sformatf("%0d fine steps over %0d periods, expected %0d within %0d", total, periods,
                       expected, tolerance));
  if (most > periods)
    tb_error($sformatf("a phase pulsed %0d times in %0d periods", most, periods));
  check_modulator_counters();
endtask

// STEPS UP IN K
// The count of phases driven high follows the command's own k from the
// modulator pipeline on (check_count).
task automatic wait_window_start(input int unsigned nph, input int unsigned slot_in_window);
  int unsigned window_slots;
  window_slots = 1 << (4 - nph);
  do @(posedge clk);
  while (!(model.s.cycle == 0 && model.s.slot % window_slots == slot_in_window));
endtask

// Manual commands at the reset timing: 128 (k = 0, a head pulse of four
// cycles) and then 15400 (k = N-1) in the same window, which reaches hm_lsb
// after the head fell. At 4 phases also 14336 to 0 and back inside one
// window, and the start of the loop on a duty of 12287.5, which dithers
// across the boundary of k = N-1. +kstep_nph sets the phase count.
task automatic test_kstep_manual();
  int unsigned nph = 4;
  void'($value$plusargs("kstep_nph=%d", nph));
  do_reset();
  set_phases(nph);
  start_running(16 * 128);
  repeat (4) begin
    set_manual_duty(16 * 128);
    wait_cycles(PeriodCycles + $urandom_range(0, 200));
    wait_window_start(nph, 0);
    reg_write(ADDR_MANUAL_DUTY, 16 * 15400);
    wait_cycles(PeriodCycles);
  end
  $display("%0d phases, 128 to 15400: %0d cycles off the command's k", 1 << nph,
           count_errors);

  if (nph == 2) begin
    repeat (4) begin
      set_manual_duty(16 * 14336);
      wait_window_start(nph, 3);
      wait_window_start(nph, 0);
      reg_write(ADDR_MANUAL_DUTY, 0);
      wait_window_start(nph, 1);
      reg_write(ADDR_MANUAL_DUTY, 16 * 14336);
      wait_cycles(PeriodCycles + $urandom_range(0, 200));
    end
    $display("4 phases, 14336 to 0 and back: %0d cycles off the command's k", count_errors);
    repeat (4) begin
      reg_write(ADDR_CTRL, 32'h0);
      reg_write(ADDR_MANUAL_DUTY, 16 * 12288 - 8);
      wait_cycles($urandom_range(40, 400));
      reg_write(ADDR_CTRL, 32'h3);
      wait_cycles(2 * PeriodCycles);
    end
    $display("4 phases, start at 12287.5: %0d cycles off the command's k", count_errors);
  end
  $display("%0d phases: %0d cycles checked against the command's k", 1 << nph, count_checked);
  check_modulator_counters();
endtask

// PASSED PHASE AT K = N - 1
// Manual commands with MIN_ON 2 and MAX_ON 512: a head pulse at k = 0 of 4,
// 35 and 99 cycles (128, 1120 and 3168 at 16, 8 and 4 phases) and a step to
// k = N - 1 (15376, 14500 and 12400) in force from the last slot of window w,
// which hm_lsb sees in cycle 6 of that slot, after the head fell. The step
// raises the D of window w at rel = N - 1 with the others, and at the start
// of window w + 1 it is a passed phase. The fallen head, D of w + 1, has then
// been low for 28 or 29 cycles. With +passed_min_off up to 28 it rises there
// by a count rise and the passed phase falls, and with 31 it cannot rise and
// the passed phase stays high (modulator notes, Run of high phases). The
// phases of the step have been high for 25 cycles there, so with
// +passed_min_on=31 (8 and 4 phases) the passed phase is stuck and stays
// high beside the count-risen D. The pins
// follow the model, and the test checks the model's phases at that start
// against the rule and that every trial reached the case.
task automatic test_passed_phase();
  int unsigned nph = 4;
  int unsigned min_off = 2;
  int unsigned min_on = 2;
  int unsigned n;
  int unsigned window_slots;
  int unsigned head_duty;
  int unsigned step_duty;
  int unsigned designated;
  int unsigned head;
  int unsigned replaced_before;
  int unsigned kept_before;
  bit          blocked;
  bit          stuck;
  void'($value$plusargs("passed_nph=%d", nph));
  void'($value$plusargs("passed_min_on=%d", min_on));
  void'($value$plusargs("passed_min_off=%d", min_off));
  case (nph)
    4: begin
      head_duty = 128;
      step_duty = 15376;
    end
    3: begin
      head_duty = 1120;
      step_duty = 14500;
    end
    default: begin
      nph = 2;
      head_duty = 3168;
      step_duty = 12400;
    end
  endcase
  n = 1 << nph;
  window_slots = NumPhases / n;
  blocked = min_off >= 30;
  stuck = min_on >= 26;
  do_reset();
  set_phases(nph);
  set_timing(min_on, min_off, 512);
  apply_and_wait();
  start_running(16 * head_duty);

  for (int trial = 0; trial < 4; trial++) begin
    set_manual_duty(16 * head_duty);
    wait_cycles(PeriodCycles);
    designated = $urandom_range(0, n - 1) * window_slots;
    head = (designated + window_slots) % NumPhases;

    // Step in force from the last slot of window w
    wait_slot_cycle((designated + window_slots + NumPhases - 2) % NumPhases, 2);
    reg_write(ADDR_MANUAL_DUTY, 16 * step_duty);
    do @(posedge clk); while (model.s.lsb_k != n - 1);
    if (model.s.slot != (head + NumPhases - 1) % NumPhases || model.s.pwm[head])
      tb_error($sformatf(
               "passed phase, trial %0d: the step reached slot %0d.%0d with phases %h",
               trial,
               model.s.slot,
               model.s.cycle,
               model.s.pwm
               ));
    replaced_before = model.passed_phases;
    kept_before = model.passed_kept;

    // Start of window w + 1, where the fallen head is D
    do @(posedge clk); while (!(model.s.cycle == 0 && model.s.slot == head));
    if (blocked) begin
      if (model.passed_kept != kept_before + 1 || model.passed_phases != replaced_before)
        tb_error($sformatf(
                 "passed phase, trial %0d: the model kept no passed phase at slot %0d", trial, head
                 ));
      if (model.s.pwm[head] || !model.s.pwm[designated])
        tb_error($sformatf(
                 "passed phase, trial %0d: phases %h at slot %0d, phase %0d high and %0d low expected",
                 trial,
                 model.s.pwm,
                 head,
                 designated,
                 head
                 ));
    end else begin
      if (model.passed_phases != replaced_before + 1 || model.passed_kept != kept_before)
        tb_error($sformatf(
                 "passed phase, trial %0d: no count rise in place of a passed phase at slot %0d",
                 trial,
                 head
                 ));
      if (stuck && !(model.s.pwm[head] && model.s.pwm[designated]))
        tb_error($sformatf(
                 "passed phase, trial %0d: phases %h at slot %0d, phases %0d and %0d high expected",
                 trial,
                 model.s.pwm,
                 head,
                 head,
                 designated
                 ));
      if (!stuck && (!model.s.pwm[head] || model.s.pwm[designated]))
        tb_error($sformatf(
                 "passed phase, trial %0d: phases %h at slot %0d, phase %0d high and %0d low expected",
                 trial,
                 model.s.pwm,
                 head,
                 head,
                 designated
                 ));
    end
    wait_cycles(PeriodCycles);
  end
  $display("%0d phases, MIN_ON %0d, MIN_OFF %0d, %0d to %0d: %0d cycles off the command's k", n,
           min_on, min_off, head_duty, step_duty, count_errors);
  check_modulator_counters();
endtask

// PID on bank 1 with KP1 = 40000 alone, the integrator loaded with a manual
// duty of 0 and the target at VADC_CENTER. A rail sample in cycle 4 of every
// slot holds the command near 234 (k = 0), then one sample steps it to about
// 11484 (k = 11) after the head fell. A phase must rise within 10 cycles of
// that sample (no phase rises inside a window at k = 0), and the count must
// follow the command's k from then on.
task automatic test_kstep_loop();
  int unsigned waited;
  longint sample_cycle;
  longint change_cycle;
  logic [15:0] pins_before;
  logic [15:0] pins;
  do_reset();
  reg_write(ADDR_KP1, 32'd40000);
  reg_write(ADDR_KI1, 32'd0);
  reg_write(ADDR_KD1, 32'd0);
  reg_write(ADDR_DFILT1, 32'd0);
  reg_write(ADDR_BANK, 32'd1);
  apply_and_wait();
  vadc_offset = 4;
  start_running(0);
  send_target(12'd3000, 3'd7, waited);
  wait_cycles(PeriodCycles);
  reg_write(ADDR_CTRL, 32'h1);
  for (int step = 0; step < 6; step++) begin
    int unsigned slot;
    vadc_value = -10'sd3;
    wait_cycles(2 * PeriodCycles + $urandom_range(0, 200));
    slot = $urandom_range(0, 15);
    wait_slot_cycle(slot, 8);
    vadc_value = -10'sd147;

    // The step sample goes out in cycle 4 of the next slot
    wait_slot_cycle((slot + 1) % 16, 4);
    @(negedge clk);
    sample_cycle = cycle_count;
    pins_before = phase_en & phase_pwm;
    change_cycle = 0;
    while (cycle_count < sample_cycle + 2 * SlotCycles && change_cycle == 0) begin
      @(negedge clk);
      pins = phase_en & phase_pwm;
      if ((pins & ~pins_before) != 0) change_cycle = cycle_count;
      pins_before = pins;
    end
    $display("step %0d: sample in cycle %0d, first rise %0d cycles later, k %0d", step,
             sample_cycle, change_cycle - sample_cycle, model.s.lsb_k);
    if (change_cycle == 0 || change_cycle > sample_cycle + 10)
      tb_error($sformatf("step %0d: no phase rose within 10 cycles of the sample in cycle %0d",
                         step, sample_cycle));
  end
  $display("loop: %0d cycles checked against the command's k", count_checked);
  check_modulator_counters();
endtask

// HIGH-PHASE COUNT FROM THE MANUAL DUTY
// The pins of cycle p carry the decision of cycle p-2, made on the command
// that hm_lsb held then, with the limits of that cycle and split at the phase
// count of cycle p-1. The testbench follows that command from the bus alone.
// MANUAL_DUTY is taken in cycle 0 of a slot and issued in cycle 4, clipped to
// the duty limit, so it reaches the pins in cycle 8, and a duty limit copied
// at a period start reaches them in cycle 4. Until then the pins are checked
// against the command before.
typedef struct {
  int unsigned nph;
  int unsigned min_on;
  int unsigned min_off;
  int unsigned max_on;
} pin_settings_t;

localparam int unsigned PinHistory = 8;

bit pin_count_on;
bit pin_count_stop;
longint pin_anchor;  // cycle_count of cycle 0 of slot 0
longint pin_period_mark;  // period P of the scenario
longint pin_write_at[logic [11:0]];  // access cycle of the last write, from the anchor
int unsigned pin_checked;
int unsigned pin_excused;
int unsigned pin_failures;
int unsigned pin_stretches;

function automatic int unsigned pin_duty_limit(pin_settings_t settings);
  int unsigned cycles;
  cycles = (settings.max_on < PeriodCycles - settings.min_off) ? settings.max_on :
      PeriodCycles - settings.min_off;
  return ((cycles * 32 > 16383) ? 16383 : cycles * 32) * 16;
endfunction

function automatic string pin_place(longint position);
  longint period;
  string  name;
  period = position / PeriodCycles - pin_period_mark;
  name   = "P";
  if (period > 0) name = $sformatf("P+%0d", period);
  if (period < 0) name = $sformatf("P-%0d", -period);
  return $sformatf(
      "period %s, slot %0d, cycle %0d",
      name,
      (position / SlotCycles) % NumPhases,
      position % SlotCycles
  );
endfunction

function automatic logic [31:0] pin_merge(logic [31:0] old_value, logic [31:0] data,
                                          logic [3:0] strobes);
  logic [31:0] lanes;
  for (int b = 0; b < 4; b++) lanes[8*b+:8] = strobes[b] ? 8'hFF : 8'h00;
  return (old_value & ~lanes) | (data & lanes);
endfunction

task automatic watch_pin_count();
  pin_settings_t shadow;
  pin_settings_t pending;
  pin_settings_t in_force;
  pin_settings_t settings_at[PinHistory];
  pin_settings_t decision;
  int unsigned command_low_at[PinHistory];
  int unsigned command_high_at[PinHistory];
  bit shed_armed_at[PinHistory];
  int unsigned staying_nph_at[PinHistory];
  logic [31:0] timing_word;
  logic [31:0] phases_word;
  logic [31:0] manual_word;
  logic [31:0] ctrl_word;
  bit apply_pending;
  bit apply_armed;
  bit manual_slot;
  bit issue_due;
  int unsigned taken;
  int unsigned issued;
  int unsigned held;
  int unsigned limit14;
  longint position;
  int unsigned slot;
  int unsigned cycle;
  int unsigned count_nph;
  int unsigned k_low;
  int unsigned k_high;
  int unsigned count;
  int unsigned stuck;
  int unsigned allowed;
  longint on_time;
  bit [15:0] high;
  bit [15:0] high_before;
  bit [15:0] pwm_before;
  bit [15:0] code_loaded;
  bit [15:0] fallen;
  bit [15:0] coded_fall;
  longint rise_at[16];
  longint fall_at[16];
  bit failing;
  longint stretch_start;
  string place;
  string stretch_place;

  // Reset values
  timing_word = 32'h0200_0202;
  phases_word = 32'h4;
  manual_word = '0;
  ctrl_word = '0;
  shadow = '{nph: 4, min_on: 2, min_off: 2, max_on: 512};
  pending = shadow;
  in_force = shadow;
  apply_pending = 1'b0;
  apply_armed = 1'b0;
  manual_slot = 1'b0;
  issue_due = 1'b0;
  taken = 0;
  issued = 0;
  held = 0;
  high_before = '0;
  pwm_before = '0;
  code_loaded = '0;
  fallen = '0;
  coded_fall = '0;
  failing = 1'b0;
  stretch_start = 0;
  pin_checked = 0;
  pin_excused = 0;
  pin_failures = 0;
  pin_stretches = 0;
  pin_write_at.delete();
  foreach (rise_at[q]) begin
    rise_at[q] = 0;
    fall_at[q] = 0;
  end
  foreach (settings_at[i]) begin
    settings_at[i] = shadow;
    command_low_at[i] = 0;
    command_high_at[i] = 0;
    shed_armed_at[i] = 1'b0;
    staying_nph_at[i] = shadow.nph;
  end

  // Anchor
  if (!(model.s.slot == 0 && model.s.cycle == 0))
    tb_error("pin count: started outside the first cycle after reset");
  while (!(model.s.slot == 0 && model.s.cycle == 0)) @(posedge clk);
  @(negedge clk);
  pin_anchor = longint'(cycle_count);

  forever begin
    if (pin_count_stop) break;
    position = longint'(cycle_count) - pin_anchor;
    slot = (position / SlotCycles) % NumPhases;
    cycle = position % SlotCycles;

    // Apply at the edge that starts this cycle
    if (cycle == 0 && slot == 0 && apply_armed) begin
      in_force = pending;
      apply_armed = 1'b0;
    end
    if (cycle == 0 && slot == NumPhases - (1 << (4 - in_force.nph)) && apply_pending) begin
      pending = shadow;
      apply_armed = 1'b1;
      apply_pending = 1'b0;
    end

    // Compensator and requantizer
    if (cycle == 0) begin
      manual_slot = ctrl_word[1];
      taken = manual_word[17:0];
    end
    if (cycle == 3) begin
      issue_due = manual_slot && ctrl_word[0];
      issued = (taken < pin_duty_limit(in_force)) ? taken : pin_duty_limit(in_force);
    end
    if (cycle == 4 && issue_due) held = issued;
    if (!ctrl_word[0]) held = 0;
    limit14 = pin_duty_limit(in_force) >> 4;
    settings_at[position%PinHistory] = in_force;
    shed_armed_at[position%PinHistory] = apply_armed && pending.nph < in_force.nph;
    staying_nph_at[position%PinHistory] = pending.nph;
    command_low_at[position%PinHistory] = (held >> 4 < limit14) ? held >> 4 : limit14;
    command_high_at[position%PinHistory] = ((held + 15) >> 4 < limit14) ? (held + 15) >> 4 :
        limit14;

    // Count at the pins
    high = phase_en & phase_pwm;
    count = $countones(high);
    if (pin_count_on && position >= 4) begin
      decision = settings_at[(position-2)%PinHistory];
      count_nph = settings_at[(position-1)%PinHistory].nph;
      k_low = command_low_at[(position-4)%PinHistory] >> (14 - count_nph);
      k_high = command_high_at[(position-4)%PinHistory] >> (14 - count_nph);

      // Phases that must stay high, and active phases that may be high. A low
      // phase that leaves at an armed shed may not rise in the last window.
      stuck = 0;
      allowed = 0;
      for (int q = 0; q < 16; q++) begin
        on_time = position - rise_at[q];
        if (high_before[q] && on_time < decision.min_on &&
            (decision.max_on == 512 || on_time < decision.max_on))
          stuck++;
        if (q % (1 << (4 - count_nph)) != 0) continue;
        if (high_before[q]) begin
          if (decision.max_on == 512 || on_time < decision.max_on) allowed++;
        end else if (shed_armed_at[(position-2)%PinHistory] &&
                     q % (1 << (4 - staying_nph_at[(position-2)%PinHistory])) != 0) begin
          continue;
        end else if (!fallen[q] || position - fall_at[q] >= decision.min_off + coded_fall[q]) begin
          allowed++;
        end
      end

      if (stuck > k_high + 1 || allowed < k_low) begin
        pin_excused++;
      end else begin
        pin_checked++;
        if (count < k_low || count > k_high + 1) begin
          pin_failures++;
          place = pin_place(position);
          if (!failing) begin
            failing = 1'b1;
            stretch_start = position;
            stretch_place = place;
            pin_stretches++;
          end
          if (pin_failures <= 40)
            $display(
                "pin count: %s: %0d phases high (%h) with k = %0d from MANUAL_DUTY, %0d active phases may be high, %0d must stay high",
                place,
                count,
                high,
                k_low,
                allowed,
                stuck
            );
        end else if (failing) begin
          failing = 1'b0;
          tb_error($sformatf(
                   "%0d cycles from %s with a phase count outside k or k+1",
                   position - stretch_start,
                   stretch_place
                   ));
        end
      end
    end

    // Rises and falls at the pins. A fall spends a loaded code, and the
    // phase may rise again a cycle later than after a fall without one.
    for (int q = 0; q < 16; q++) begin
      if (high[q] && !high_before[q]) rise_at[q] = position;
      if (!high[q] && high_before[q]) begin
        fall_at[q] = position;
        fallen[q] = 1'b1;
        coded_fall[q] = pwm_before[q] && !phase_pwm[q] && code_loaded[q] && phase_en[q];
      end
      if (pwm_before[q] && !phase_pwm[q]) code_loaded[q] = 1'b0;
    end
    if (fine_strobe === 1'b1) code_loaded[fine_phase] = 1'b1;
    high_before = high;
    pwm_before  = phase_pwm;

    // Writes take effect from the next cycle
    if (apb.psel && apb.penable && apb.pwrite && apb.pready === 1'b1 && apb.pslverr !== 1'b1) begin
      pin_write_at[apb.paddr&12'hFFC] = position;
      case (apb.paddr & 12'hFFC)
        ADDR_MANUAL_DUTY: manual_word = pin_merge(manual_word, apb.pwdata, apb.pstrb);
        ADDR_CTRL: ctrl_word = pin_merge(ctrl_word, apb.pwdata, apb.pstrb);
        ADDR_PHASES: begin
          phases_word = pin_merge(phases_word, apb.pwdata, apb.pstrb);
          shadow.nph  = (phases_word[2:0] > 4) ? 4 : phases_word[2:0];
        end
        ADDR_TIMING: begin
          timing_word = pin_merge(timing_word, apb.pwdata, apb.pstrb);
          shadow.min_on = timing_word[4:0];
          shadow.min_off = timing_word[12:8];
          shadow.max_on = timing_word[25:16];
          if (shadow.max_on == 0) shadow.max_on = 1;
          if (shadow.max_on > 512) shadow.max_on = 512;
        end
        ADDR_APPLY: if (apb.pstrb[0] && apb.pwdata[0]) apply_pending = 1'b1;
        default: ;
      endcase
    end
    @(negedge clk);
  end

  if (failing)
    tb_error($sformatf(
             "%0d cycles from %s with a phase count outside k or k+1",
             position - stretch_start,
             stretch_place
             ));
endtask

// Starts right after reset, while every register holds its reset value
task automatic start_pin_count();
  pin_count_on = 1'b0;
  pin_count_stop = 1'b0;
  pin_period_mark = 0;
  fork
    watch_pin_count();
  join_none
endtask

task automatic finish_pin_count(input string what);
  pin_count_on   = 1'b0;
  pin_count_stop = 1'b1;
  wait_cycles(3);
  $display(
      "%s: %0d cycles checked against MANUAL_DUTY, %0d excused by the limits, %0d failed in %0d stretches",
      what, pin_checked, pin_excused, pin_failures, pin_stretches);
  if (pin_checked == 0) tb_error($sformatf("%s: no cycle checked", what));
  if (!check_timing) tb_error($sformatf("%s: the pulse timing check is off", what));
  $display("%s: %0d pulse timing errors through the delay-line model", what, timing_errors);
endtask

// Marks the period that starts at the edge this call returns at as period P
task automatic start_period_p();
  wait_period_start();
  @(negedge clk);
  pin_period_mark = (longint'(cycle_count) - pin_anchor) / PeriodCycles;
endtask

task automatic expect_written(input logic [11:0] addr, input longint period,
                              input int unsigned slot);
  longint position;
  if (!pin_write_at.exists(addr)) begin
    tb_error($sformatf("no write of %s seen", hm_reg_name(addr)));
    return;
  end
  position = pin_write_at[addr];
  $display("%s written in %s", hm_reg_name(addr), pin_place(position));
  if (position / PeriodCycles != pin_period_mark + period ||
      (position / SlotCycles) % NumPhases != slot)
    tb_error($sformatf(
             "%s written in %s, expected slot %0d", hm_reg_name(addr), pin_place(position), slot));
endtask

task automatic expect_in_cycle(input logic [11:0] addr, input int unsigned slot,
                               input int unsigned cycle, input logic [31:0] expected,
                               input logic [31:0] mask = '1);
  int unsigned position;
  position = (slot * SlotCycles + cycle + PeriodCycles - 2) % PeriodCycles;
  wait_slot_cycle(position / SlotCycles, position % SlotCycles);
  reg_expect(addr, expected, mask);
endtask

// THE LAST WINDOW BEFORE AN ARMED SHED
// 16 phases at the reset timing and a zero command for two periods. In period
// P the shed to +shed_nph (3 or 1) is written and applied in slot 9, so it is
// armed at the last window start (slot 15) and copied at the start of P+1.
// MANUAL_DUTY (+shed_duty, 2520 x 16 by default, k = 2) is written in slot
// 12 and held by hm_lsb from cycle 6 of slot 13. Phases 14 and 15 rise at
// once and phase 0 as the head of slot 14, while phase 1, the head of slot
// 15, leaves the active set. The count must stay at k or k+1 through the
// rest of P with the phases that stay active, and after the shed.
task automatic test_shed_window();
  int unsigned nph = 3;
  int unsigned duty18 = 16 * 2520;
  bit [15:0] shed;
  string what;
  void'($value$plusargs("shed_nph=%d", nph));
  void'($value$plusargs("shed_duty=%d", duty18));
  what = $sformatf("shed to %0d phases, MANUAL_DUTY %0d x 16", 1 << nph, duty18 / 16);
  do_reset();
  start_pin_count();
  set_timing(2, 2, 512);
  apply_and_wait();
  vadc_value = 10'sd0;
  vadc_auto  = 1'b1;
  iadc_auto  = 1'b1;
  reg_write(ADDR_MANUAL_DUTY, 0);
  reg_write(ADDR_CTRL, 32'h3);
  pin_count_on = 1'b1;

  // Two whole periods at zero
  repeat (2) wait_period_start();
  start_period_p();

  // Shed armed at slot 15 and copied at P+1
  write_in_cycle(ADDR_PHASES, nph, 9, 4);
  reg_write(ADDR_APPLY, 32'h1);
  reg_expect(ADDR_STATUS, 32'h0000_002C, 32'h0000_003F);
  write_in_cycle(ADDR_MANUAL_DUTY, duty18, 12, 10);
  reg_expect(ADDR_DUTY, 32'd0);
  expect_in_cycle(ADDR_DUTY, 13, 9, duty18 / 16);
  expect_in_cycle(ADDR_STATUS, 15, 2, 32'h0000_0034, 32'h0000_003F);

  // Cycle 30 of slot 15 and, back to back, cycle 0 of P+1
  expect_in_cycle(ADDR_STATUS, 15, 30, 32'h0000_0034, 32'h0000_003F);
  reg_expect(ADDR_STATUS, 32'h0000_0020 | nph, 32'h0000_003F);
  expect_written(ADDR_PHASES, 0, 9);
  expect_written(ADDR_APPLY, 0, 9);
  expect_written(ADDR_MANUAL_DUTY, 0, 12);

  wait_slot_cycle(1, 0);
  @(negedge clk);
  shed = phase_en & ~hm_active(nph);
  if (shed != 0)
    tb_error($sformatf("%s: shed phases %h still enabled in slot 1 of P+1", what, shed));
  repeat (2) wait_period_start();
  finish_pin_count(what);
  reg_expect(ADDR_FAULT_STS, 32'h0);
  check_modulator_counters();
endtask

// COUNT RISE OF E BEFORE A SHED
// MIN_ON 2, MIN_OFF 2, no MAX_ON, and MANUAL_DUTY +rise_before x 16 (k = 0)
// for three periods at 2^+rise_nph phases. In period P the shed to 2^+rise_to
// phases is written in slot 9 and armed at the last window start, and
// +rise_after x 16 (k of 1 or more) is written in cycle 10 of slot 14, after
// phase 0, the head of the last window, has fallen. It reaches the pins in
// cycle 8 of slot 15. Phases that the new count needs leave at the shed, so
// phase 0 is raised again by a count rise, with no strobe, and the phases
// that stay active hold the count to the period start. At one phase phase 0
// is then D of the first window and falls at T, the command, from its count
// rise. At four phases it is D of window 0 with no designated fall, so it
// stays high with no strobe through that window, which is judged at its
// start, and falls as a run fall at the start of window 1.
task automatic watch_shed_window_end(input bit [15:0] expected, input string what);
  bit [15:0] high;
  int unsigned wrong;
  int unsigned strobes;
  wrong = 0;
  strobes = 0;
  wait_slot_cycle(15, 8);
  for (int cycle = 8; cycle < 32; cycle++) begin
    @(negedge clk);
    high = phase_en & phase_pwm;
    if (fine_strobe === 1'b1) strobes++;
    if (high !== expected) begin
      wrong++;
      if (wrong <= 4)
        $display("%s: phases %h high in cycle %0d of slot 15, expected %h", what, high, cycle,
                 expected);
    end
  end
  if (wrong != 0)
    tb_error($sformatf(
             "%s: %0d cycles from cycle 8 of slot 15 without phases %h alone high",
             what,
             wrong,
             expected
             ));
  if (strobes != 0) tb_error($sformatf("%s: %0d strobes after the count rise", what, strobes));
endtask

// Phase 0 from the period start to the start of window 1, where the pins
// show its run fall a cycle later
task automatic watch_own_window(input int unsigned nph_to, input int unsigned starts_before,
                                input string what);
  int unsigned window_cycles;
  int unsigned low_cycles;
  int unsigned strobes;
  window_cycles = SlotCycles << (4 - nph_to);
  low_cycles = 0;
  strobes = 0;
  wait_period_start();
  repeat (window_cycles + 1) begin
    @(negedge clk);
    if (!(phase_en[0] && phase_pwm[0])) low_cycles++;
    if (fine_strobe === 1'b1 && fine_phase == 0) strobes++;
  end
  @(negedge clk);
  if (low_cycles != 0)
    tb_error($sformatf("%s: phase 0 low for %0d cycles of window 0", what, low_cycles));
  if (strobes != 0) tb_error($sformatf("%s: %0d strobes for phase 0 in window 0", what, strobes));
  if (phase_pwm[0] !== 1'b0)
    tb_error($sformatf("%s: phase 0 still high in cycle 1 of window 1", what));
  if (model.count_rise_starts == starts_before)
    tb_error($sformatf("%s: the model did not judge window 0 at its start after the count rise",
                       what));
endtask

// Rise time and width through the delay-line model of the next pulse of a
// phase to end
task automatic next_pulse(input int unsigned phase, input int unsigned cycles,
                          output longint rise, output longint width);
  rise  = -1;
  width = -1;
  repeat (cycles) begin
    @(negedge clk);
    if (line_fall[phase]) begin
      rise  = longint'(line_rise_time[phase]);
      width = longint'(line_fall_time[phase]) - rise;
      return;
    end
  end
endtask

task automatic test_count_rise_shed();
  int unsigned nph = 4;
  int unsigned nph_to = 0;
  int unsigned duty_before = 80;
  int unsigned duty_after = 1365;
  int unsigned k;
  int unsigned rises_before;
  int unsigned starts_before;
  bit [15:0] expected;
  longint raised;
  longint rise;
  longint width;
  string what;
  void'($value$plusargs("rise_nph=%d", nph));
  void'($value$plusargs("rise_to=%d", nph_to));
  void'($value$plusargs("rise_before=%d", duty_before));
  void'($value$plusargs("rise_after=%d", duty_after));
  what = $sformatf("%0d to %0d phases, %0d then %0d", 1 << nph, 1 << nph_to, duty_before,
                   duty_after);
  k = duty_after >> (14 - nph);
  do_reset();
  start_pin_count();
  set_timing(2, 2, 512);
  reg_write(ADDR_PHASES, nph);
  apply_and_wait();
  vadc_value = 10'sd0;
  vadc_auto  = 1'b1;
  iadc_auto  = 1'b1;
  reg_write(ADDR_MANUAL_DUTY, 16 * duty_before);
  reg_write(ADDR_CTRL, 32'h3);
  pin_count_on = 1'b1;
  repeat (3) wait_period_start();
  start_period_p();
  rises_before = model.count_rises;
  starts_before = model.count_rise_starts;

  // Shed armed at the last window start and copied at P+1
  write_in_cycle(ADDR_PHASES, nph_to, 9, 2);
  write_in_cycle(ADDR_APPLY, 32'h1, 9, 6);
  reg_expect(ADDR_STATUS, 32'h0000_0028 | nph, 32'h0000_003F);
  write_in_cycle(ADDR_MANUAL_DUTY, 16 * duty_after, 14, 10);
  expect_written(ADDR_PHASES, 0, 9);
  expect_written(ADDR_APPLY, 0, 9);
  expect_written(ADDR_MANUAL_DUTY, 0, 14);

  // Phase 0 and the staying phases that the count needs, in rotation order
  expected = 16'h0001;
  for (int r = 1; r < k; r++) expected[(r << (4 - nph_to)) % 16] = 1'b1;
  watch_shed_window_end(expected, what);
  raised = longint'(line_rise_time[0]);
  if (model.count_rises == rises_before)
    tb_error($sformatf("%s: the model saw no count rise", what));

  // The pulse raised in slot 15 lasts the command
  if (nph_to == 0) begin
    next_pulse(0, PeriodCycles, rise, width);
    $display("%s: phase 0 on for %0d fine steps from %0d, raised in slot 15 at %0d", what, width,
             rise, raised);
    if (rise != raised || width != duty_after)
      tb_error($sformatf(
               "%s: phase 0 on for %0d fine steps from %0d, expected %0d from its rise in slot 15 at %0d",
               what,
               width,
               rise,
               duty_after,
               raised
               ));
  end
  if (nph_to >= 2) watch_own_window(nph_to, starts_before, what);
  repeat (2) wait_period_start();
  finish_pin_count(what);
  reg_expect(ADDR_FAULT_STS, 32'h0);
  check_modulator_counters();
endtask

// COUNT RISE AFTER A BOOST
// 4 phases, MIN_ON 2, MIN_OFF 24, MAX_ON 136 (duty limit 4352), bank 1 with
// kp alone (40000), BOOST_CFG 100 and BOOST_TIME 128 cycles with a hold-off
// of 200. The rail sample comes in cycle 16 of every slot, steady at -3
// (command 234, k = 0). In period P the samples of slots 0 to 5 are -120,
// -3, -3, -120, -30 and -3, so a boost runs from cycle 19 of slot 0 and ends
// on the duty limit (k = 1) before -30 (2344, k = 0) takes over. From slot 6
// the sample is -54 (4218, k = 1), which is itself above the boost threshold,
// so a second boost runs from cycle 19 of slot 11 to cycle 19 of slot 15.
// After it the phases fall in turn: phase 0 at MAX_ON, phase 8 when the
// boost ends, phase 12 at its T and phase 4 at MAX_ON. At the start of
// window 0 of P+1 only phase 0, D of that window, has been off for MIN_OFF,
// so it rises there by a count rise and the window is judged at its start.
task automatic test_count_rise_boost();
  int unsigned waited;
  int unsigned rises_before;
  int unsigned starts_before;
  logic [31:0] ramp;
  int signed   samples[6] = '{-120, -3, -3, -120, -30, -3};
  do_reset();
  reg_write(ADDR_KP1, 32'd40000);
  reg_write(ADDR_KI1, 32'd0);
  reg_write(ADDR_KD1, 32'd0);
  reg_write(ADDR_DFILT1, 32'd0);
  reg_write(ADDR_BANK, 32'd1);
  set_timing(2, 24, 136);
  reg_write(ADDR_BOOST_CFG, 32'd100);
  reg_write(ADDR_BOOST_TIME, (32'd200 << 16) | 32'd128);
  set_phases(2);
  vadc_offset = 16;
  start_running(0);
  send_target(12'd3000, 3'd7, waited);
  do reg_read(ADDR_RAMP, ramp); while (ramp[31]);
  vadc_value = -10'sd3;
  wait_cycles(2 * SlotCycles);
  reg_write(ADDR_CTRL, 32'h1);
  wait_cycles(2 * PeriodCycles);

  // First boost, k = 0, then k = 1 and the second boost
  wait_period_start();
  foreach (samples[i]) begin
    vadc_value = 10'(samples[i]);
    wait_cycles(SlotCycles);
  end
  vadc_value = -10'sd54;
  wait_slot_cycle(15, 31);
  rises_before  = model.count_rises;
  starts_before = model.count_rises_at_start;

  // Window 0 of P+1
  wait_slot_cycle(0, 2);
  if (model.count_rises_at_start != starts_before + 1 || model.count_rises != rises_before + 1)
    tb_error("count rise after a boost: the model saw no count rise at the start of window 0");
  if ((phase_en & phase_pwm) != 16'h0001)
    tb_error($sformatf(
             "count rise after a boost: phases %h driven high in cycle 1 of window 0, phase 0 alone expected",
             phase_en & phase_pwm
             ));
  wait_cycles(2 * PeriodCycles);
  check_modulator_counters();
endtask

// FALLEN HEAD RAISED BY A COUNT RISE
// 4 phases, MIN_ON 31, MIN_OFF 31, and bank 1 with kp alone (40000), the rail
// sample in cycle 8 of every slot at -160 (command 12500, k = 3 = N - 1).
// One sample of 0 in slot 0 drops the command to 0, so the head, phase 4,
// falls at once as E and stays E to the end of window 0. Phases 0 and 12 are
// low as well, and phase 8, which rose at the window start, falls when its
// MIN_ON expires. The sample of -160 in slot 1 brings k = 3 back while phase
// 8 is still inside its MIN_OFF, so the other phases cannot make k and phase 4
// rises again by a count rise. It is E of window 1, at four phases, so it has
// no designated fall and no strobe there and stays high through the window,
// which is judged at its start.
task automatic test_count_rise_held();
  int unsigned waited;
  int unsigned rises_before;
  int unsigned held_before;
  int unsigned low_cycles;
  int unsigned strobes;
  bit raised;
  logic [31:0] ramp;
  do_reset();
  reg_write(ADDR_KP1, 32'd40000);
  reg_write(ADDR_KI1, 32'd0);
  reg_write(ADDR_KD1, 32'd0);
  reg_write(ADDR_DFILT1, 32'd0);
  reg_write(ADDR_BANK, 32'd1);
  set_timing(31, 31, 512);
  set_phases(2);
  vadc_offset = 8;
  start_running(0);
  send_target(12'd3000, 3'd7, waited);
  do reg_read(ADDR_RAMP, ramp); while (ramp[31]);
  vadc_value = -10'sd160;
  wait_cycles(2 * SlotCycles);
  reg_write(ADDR_CTRL, 32'h1);
  wait_cycles(2 * PeriodCycles);
  rises_before = model.count_rises;
  held_before = model.count_rise_starts;

  // Drop to 0 for one slot
  wait_slot_cycle(0, 0);
  vadc_value = 10'sd0;
  wait_cycles(SlotCycles);
  vadc_value = -10'sd160;

  // Phase 4 rises in slot 1 and stays high, with no strobe, through window 1.
  // The pins of cycle 0 of slot 8 still show the last cycle of window 1.
  raised = 1'b0;
  low_cycles = 0;
  strobes = 0;
  repeat (7 * SlotCycles + 1) begin
    @(negedge clk);
    if (phase_en[4] && phase_pwm[4]) raised = 1'b1;
    else if (raised) low_cycles++;
    if (raised && fine_strobe === 1'b1 && fine_phase == 4) strobes++;
  end
  if (!raised) tb_error("fallen head: phase 4 not driven high again in window 0");
  if (low_cycles != 0)
    tb_error($sformatf("fallen head: phase 4 low for %0d cycles before the end of window 1",
                       low_cycles));
  if (strobes != 0) tb_error($sformatf("fallen head: %0d strobes for phase 4", strobes));
  if (model.count_rises == rises_before) tb_error("fallen head: the model saw no count rise");
  if (model.count_rise_starts == held_before)
    tb_error("fallen head: the model judged no window at its start with E high from a count rise");
  wait_cycles(2 * PeriodCycles);
  check_modulator_counters();
endtask

// BOOST IN THE WINDOW OF A COUNT RISE
// The start of test_count_rise_held, with BOOST_CFG 400 and BOOST_TIME 32
// cycles with a hold-off of 200, so the steady sample of -160 stays below the
// boost threshold. Phase 4 rises again by a count rise in slot 1, and one
// sample of -250 in slot 2 starts a boost that ends in slot 3, inside window
// 0. The boost ends the count rise and the hold of E, so phase 4 is from then
// on a phase that the boost raised. As D of window 1 it keeps its designated
// fall, committed at the end of that window, so it stays high across the
// start of window 2, where the count rise alone would have let the run drop
// it, and window 1 is judged at the commit.
task automatic test_count_rise_boost_mid();
  int unsigned waited;
  int unsigned rises_before;
  int unsigned boosts_before;
  int unsigned starts_before;
  int unsigned low_cycles;
  logic [31:0] ramp;
  do_reset();
  reg_write(ADDR_KP1, 32'd40000);
  reg_write(ADDR_KI1, 32'd0);
  reg_write(ADDR_KD1, 32'd0);
  reg_write(ADDR_DFILT1, 32'd0);
  reg_write(ADDR_BANK, 32'd1);
  set_timing(31, 31, 512);
  reg_write(ADDR_BOOST_CFG, 32'd400);
  reg_write(ADDR_BOOST_TIME, (32'd200 << 16) | 32'd32);
  set_phases(2);
  vadc_offset = 8;
  start_running(0);
  send_target(12'd3000, 3'd7, waited);
  do reg_read(ADDR_RAMP, ramp); while (ramp[31]);
  vadc_value = -10'sd160;
  wait_cycles(2 * SlotCycles);
  reg_write(ADDR_CTRL, 32'h1);
  wait_cycles(2 * PeriodCycles);
  rises_before = model.count_rises;
  boosts_before = model.count_rise_boosts;
  starts_before = model.count_rise_starts;

  // Drop to 0 for one slot, then the boost a slot after the count rise
  wait_slot_cycle(0, 0);
  vadc_value = 10'sd0;
  wait_cycles(SlotCycles);
  vadc_value = -10'sd160;
  wait_cycles(SlotCycles);
  vadc_value = -10'sd250;
  wait_cycles(SlotCycles);
  vadc_value = -10'sd160;
  if (model.count_rises == rises_before)
    tb_error("boost in a count rise: the model saw no count rise");
  if (model.count_rise_boosts == boosts_before)
    tb_error("boost in a count rise: the model saw no boost while a count-risen pulse was high");

  // Phase 4 stays high from window 1 into window 2
  wait_slot_cycle(7, 0);
  low_cycles = 0;
  repeat (2 * SlotCycles) begin
    @(negedge clk);
    if (!(phase_en[4] && phase_pwm[4])) low_cycles++;
  end
  if (low_cycles != 0)
    tb_error($sformatf(
             "boost in a count rise: phase 4 low for %0d cycles of slots 7 and 8", low_cycles));
  if (model.count_rise_starts != starts_before)
    tb_error("boost in a count rise: the model kept the count rise into window 1");
  wait_cycles(2 * PeriodCycles);
  check_modulator_counters();
endtask

// COUNT RISE AND THEN K = 0
// MIN_ON 4, MIN_OFF 2, no MAX_ON, and MANUAL_DUTY 160 x 16 (k = 0, T of 5 cycles) for three
// periods at 2^+zero_nph phases. In period P the shed to one phase is written in slot 9 and
// armed at the last window start, where phase 0, the head, rises and falls 5 cycles later. The
// duty limit (k = N - 1), written in the slot before, reaches the pins in cycle 8 of the first
// slot of that window, and phase 0 rises again there by a count rise, because every other phase
// leaves at the shed. +zero_last x 16 (0 by default) is written in that slot and reaches the
// pins in cycle 8 of the next one. At 8 and 4 phases that is still the last window, where phase
// 0 stays E as the fallen head, so the k = 0 command drops it as a run fall, one clip. At 16
// phases the next slot is the first window at one phase, where phase 0 is E and falls at the T
// of 0, also one clip. From that cycle every phase is low up to the period start, and at 0
// through the two periods after it. At 160 phase 0 pulses for 5 cycles at each of those period
// starts. No strobe is issued from the last window start on.
task automatic watch_zero_drop(input int unsigned last_slot, input int unsigned last_duty,
                               input string what);
  int unsigned cycles;
  int unsigned wrong;
  int unsigned strobes;
  bit [15:0] high;
  bit [15:0] expected;
  cycles = (NumPhases - last_slot) * SlotCycles + 2 * PeriodCycles;
  wrong = 0;
  strobes = 0;
  wait_slot_cycle(last_slot, 0);
  for (int unsigned at = 0; at < cycles; at++) begin
    int unsigned in_period;
    @(negedge clk);
    in_period = (last_slot * SlotCycles + at) % PeriodCycles;
    expected = '0;
    if (at >= 1 && at < 6) expected[0] = 1'b1;
    else if (at >= 8 && at < SlotCycles + 8) expected[0] = 1'b1;
    else if (at >= SlotCycles + 8 && last_duty != 0 && in_period >= 1 && in_period < 6)
      expected[0] = 1'b1;
    high = phase_en & phase_pwm;
    if (fine_strobe === 1'b1) strobes++;
    if (high !== expected) begin
      wrong++;
      if (wrong <= 4)
        $display("%s: phases %h high in cycle %0d of slot %0d, expected %h", what, high,
                 in_period % SlotCycles, in_period / SlotCycles, expected);
    end
  end
  if (wrong != 0) tb_error($sformatf("%s: %0d cycles with the wrong phases high", what, wrong));
  if (strobes != 0)
    tb_error($sformatf("%s: %0d strobes from the last window start", what, strobes));
endtask

task automatic test_count_rise_zero();
  int unsigned nph = 3;
  int unsigned last_duty = 0;
  int unsigned high;
  int unsigned last_slot;
  int unsigned drop_slot;
  int unsigned rises_before;
  int unsigned drops_before;
  logic [31:0] clips_raised;
  logic [31:0] clips_dropped;
  string what;
  void'($value$plusargs("zero_nph=%d", nph));
  void'($value$plusargs("zero_last=%d", last_duty));
  what = $sformatf("%0d phases, count rise and then %0d", 1 << nph, last_duty);
  high = hm_duty_limit(512, 2) / 16;
  last_slot = NumPhases - (1 << (4 - nph));
  drop_slot = (last_slot + 1) % NumPhases;
  if (nph < 2 || nph > 4 || (high >> (14 - nph)) != (1 << nph) - 1 ||
      (last_duty != 0 && last_duty != 160) || (nph == 4 && last_duty != 0)) begin
    tb_error($sformatf("%s: the set-up does not give the case", what));
    return;
  end
  do_reset();
  start_pin_count();
  set_timing(4, 2, 512);
  reg_write(ADDR_PHASES, nph);
  apply_and_wait();
  vadc_value = 10'sd0;
  vadc_auto  = 1'b1;
  iadc_auto  = 1'b1;
  reg_write(ADDR_MANUAL_DUTY, 16 * 160);
  reg_write(ADDR_CTRL, 32'h3);
  pin_count_on = 1'b1;
  repeat (3) wait_period_start();
  start_period_p();
  rises_before = model.count_rises;
  drops_before = model.count_rise_zero_drops;

  fork
    watch_zero_drop(last_slot, last_duty, what);
    begin
      // Shed armed at the last window start and copied at P+1
      write_in_cycle(ADDR_PHASES, 0, 9, 2);
      write_in_cycle(ADDR_APPLY, 32'h1, 9, 6);
      reg_expect(ADDR_STATUS, 32'h0000_0028 | nph, 32'h0000_003F);
      write_in_cycle(ADDR_MANUAL_DUTY, 16 * high, last_slot - 1, 10);
      write_in_cycle(ADDR_MANUAL_DUTY, 16 * last_duty, last_slot, 10);
      expect_written(ADDR_PHASES, 0, 9);
      expect_written(ADDR_APPLY, 0, 9);
      expect_written(ADDR_MANUAL_DUTY, 0, last_slot);

      // One clip from the count rise to a slot after the drop
      wait_slot_cycle(last_slot, 20);
      reg_read(ADDR_CNT_CLIP, clips_raised);
      wait_slot_cycle(drop_slot, 20);
      reg_read(ADDR_CNT_CLIP, clips_dropped);
      if (clips_dropped - clips_raised != 1)
        tb_error($sformatf("%s: CNT_CLIP went from %0d to %0d across the drop, expected one clip",
                           what, clips_raised, clips_dropped));
    end
  join
  if (model.count_rises == rises_before)
    tb_error($sformatf("%s: the model saw no count rise", what));
  if (nph <= 3 && model.count_rise_zero_drops == drops_before)
    tb_error($sformatf("%s: the model dropped no count-risen pulse at k = 0", what));
  finish_pin_count(what);
  reg_expect(ADDR_FAULT_STS, 32'h0);
  check_modulator_counters();
endtask

// PHASES THAT ROSE TOGETHER AT A LOWERED MAXIMUM ON-TIME
// 8 phases at MIN_ON 2, MIN_OFF 2 and no MAX_ON, MANUAL_DUTY 1828 x 16 (k = 0)
// for some periods. In period P, 13551 x 16 (k = 6) is written in slot 9 and
// raises phases 0, 2, 4 and 6 together in slot 10. TIMING MIN_ON 31, MIN_OFF 8
// and MAX_ON 247 is written and applied in slot 10, in force from P+1, where
// its duty limit of 7904 (k = 3) clips the command from cycle 2. 7904 x 16 is
// written in slot 15. In cycle 63 of P+1 the four phases reach 247 cycles
// together, and the count must stay at k or k+1 across their cut.
task automatic test_max_on_together();
  string what = "8 phases, MAX_ON lowered to 247 under k = 6";
  do_reset();
  start_pin_count();
  set_timing(2, 2, 512);
  reg_write(ADDR_PHASES, 3);
  apply_and_wait();
  vadc_value = 10'sd0;
  vadc_auto  = 1'b1;
  iadc_auto  = 1'b1;
  reg_write(ADDR_MANUAL_DUTY, 16 * 1828);
  reg_write(ADDR_CTRL, 32'h3);
  pin_count_on = 1'b1;
  repeat (4) wait_period_start();
  start_period_p();
  reg_write(ADDR_IRQ_STS, 32'h08);

  // k = 6 from cycle 6 of slot 10
  write_in_cycle(ADDR_MANUAL_DUTY, 16 * 13551, 9, 10);
  expect_in_cycle(ADDR_DUTY, 10, 2, 32'd1828);
  expect_in_cycle(ADDR_DUTY, 10, 9, 32'd13551);

  // New limits armed at slot 14 and copied at P+1
  write_in_cycle(ADDR_TIMING, 32'h00F7_081F, 10, 14);
  reg_write(ADDR_APPLY, 32'h1);
  reg_expect(ADDR_STATUS, 32'h0000_002B, 32'h0000_003F);
  reg_expect(ADDR_TIMING, 32'h00F7_081F);
  $display("%s: phases %h driven high in slot 10", what, phase_en & phase_pwm);
  expect_in_cycle(ADDR_STATUS, 14, 2, 32'h0000_0033, 32'h0000_003F);
  write_in_cycle(ADDR_MANUAL_DUTY, 16 * 7904, 15, 10);
  reg_expect(ADDR_DUTY, 32'd13551);

  // Back to back from cycle 28 of slot 15 to cycle 4 of P+1
  expect_in_cycle(ADDR_IRQ_STS, 15, 28, 32'h0, 32'h08);
  reg_expect(ADDR_STATUS, 32'h0000_0033, 32'h0000_003F);
  reg_expect(ADDR_STATUS, 32'h0000_0023, 32'h0000_003F);
  reg_expect(ADDR_IRQ_STS, 32'h08, 32'h08);
  reg_expect(ADDR_DUTY, 32'd7904);
  expect_written(ADDR_MANUAL_DUTY, 0, 15);
  expect_written(ADDR_TIMING, 0, 10);
  expect_written(ADDR_APPLY, 0, 10);

  repeat (2) wait_period_start();
  finish_pin_count(what);
  reg_expect(ADDR_FAULT_STS, 32'h0);
  check_modulator_counters();
endtask

// COUNT HOLDS OF E
// Bank 1 with kp alone (40000) and the rail sample in a chosen cycle of every
// slot, so the loop steps the command at a known point of a window. Six steps
// a test, each after two quiet periods, checked against the model.
//   stuck: 16 phases, MIN_ON 16. A sample late in a slot raises k from 0 to
//     11 at once, and MANUAL_DUTY 1500 (k = 1) takes over in the next slot
//     while those phases are inside their minimum on-time, so D falls before
//     its T.
//   rise: 8 phases, MIN_ON 31. Samples in two consecutive slots of a window
//     take k from 1 to 3 and then to 0, after the head rose at rem_w = h, so
//     the next window's E stays low at its start while that head is stuck.
//   wait: 16 phases, MIN_OFF 31, MAX_ON 200, k = 3. A boost of 96 cycles
//     raises every phase, and the phases that fall at its end cannot rise
//     again in time, so E is held past its T.
task automatic test_count_hold();
  string       scenario = "stuck";
  int unsigned waited;
  int unsigned slot;
  void'($value$plusargs("hold=%s", scenario));
  do_reset();
  reg_write(ADDR_KP1, 32'd40000);
  reg_write(ADDR_KI1, 32'd0);
  reg_write(ADDR_KD1, 32'd0);
  reg_write(ADDR_DFILT1, 32'd0);
  reg_write(ADDR_BANK, 32'd1);
  case (scenario)
    "stuck": set_timing(16, 0, 512);
    "rise": begin
      set_timing(31, 0, 512);
      set_phases(3);
    end
    "wait": begin
      set_timing(2, 31, 200);
      reg_write(ADDR_BOOST_CFG, 32'd100);
      reg_write(ADDR_BOOST_TIME, (32'd200 << 16) | 32'd96);
    end
    default: tb_error($sformatf("unknown count hold scenario %s", scenario));
  endcase
  apply_and_wait();
  vadc_offset = (scenario == "stuck") ? 18 : (scenario == "rise") ? 20 : 24;
  start_running(0);
  send_target(12'd3000, 3'd7, waited);
  wait_cycles(PeriodCycles);

  for (int step = 0; step < 6; step++) begin
    // Quiet run on the loop, from an integrator loaded with 0
    vadc_value = (scenario == "stuck") ? -10'sd12 : (scenario == "rise") ? -10'sd51 : -10'sd45;
    if (step == 0 || scenario == "stuck") begin
      reg_write(ADDR_MANUAL_DUTY, 32'd0);
      wait_cycles(2 * SlotCycles);
      reg_write(ADDR_CTRL, 32'h1);
    end
    wait_cycles(2 * PeriodCycles + $urandom_range(0, 500));

    case (scenario)
      "stuck": begin
        reg_write(ADDR_MANUAL_DUTY, 16 * 1500);
        wait_slot_cycle($urandom_range(0, 15), 2);
        vadc_value = -10'sd147;
        reg_write(ADDR_CTRL, 32'h3);
        wait_cycles(2 * PeriodCycles);
      end
      "rise": begin
        slot = 2 * $urandom_range(0, 7);
        wait_slot_cycle(slot, 1);
        vadc_value = -10'sd84;
        wait_slot_cycle(slot + 1, 1);
        vadc_value = -10'sd19;
        wait_slot_cycle((slot + 3) % 16, 1);
      end
      default: begin
        vadc_value = -10'sd120;
        do @(posedge clk); while (!model.s.boost);
      end
    endcase
  end
  wait_cycles(PeriodCycles);
  check_modulator_counters();
endtask

// WAITING HEAD AFTER A MAXIMUM ON-TIME CUT
// 8 phases, MIN_ON 2, MIN_OFF 31, MAX_ON 80, and bank 1 with kp alone
// (40000) holding the command at the duty limit of 2560 (k = 1, L = 512)
// with the rail sample at -45 in cycle 13 of every slot. For window w of the
// rotation, one sample of -3 in the slot before window w - 1 (234, k = 0)
// takes every phase low, and -45 in the next slot brings k = 1 back after
// the head of window w - 1 fell, so the phase at rel = 1, the head of window
// w, rises at once. A sample of -60 in the second slot of window w - 1 starts
// a boost of 40 cycles from cycle 48 of that window. The head of window w
// then reaches MAX_ON in cycle 37 of window w while D, raised by the boost,
// stays high, too late to meet MIN_OFF at the next window start. The cycles
// from that cut to the window end are one stretch of limited cycles, so no
// limit event follows when the head is wanted at rem_w = h, and D alone is
// driven high.
function automatic int unsigned window_position();
  hm_time_t now;
  now = hm_time(model.s.cycle, model.s.slot, model.s.nph);
  return now.window_slots * SlotCycles - now.remaining;
endfunction

// The pins lag the phase states by a cycle, so the cut shows in cycle 38.
// The head rises before the boost, so the watch starts with the drop.
task automatic wait_head_cut(input int unsigned cycles, output bit found,
                             output int unsigned designated);
  bit          [15:0] high;
  bit          [15:0] high_before;
  longint             rise_at     [16];
  int unsigned        head;
  int unsigned        position;
  found = 1'b0;
  high_before = '1;
  foreach (rise_at[q]) rise_at[q] = 0;
  repeat (cycles) begin
    @(negedge clk);
    high = phase_en & phase_pwm;
    position = window_position();
    designated = hm_time(model.s.cycle, model.s.slot, model.s.nph).designated;
    head = (designated + 2) % NumPhases;
    for (int q = 0; q < 16; q++) if (high[q] && !high_before[q]) rise_at[q] = cycle_count;
    if (high_before[head] && !high[head] && high[designated] &&
        longint'(cycle_count) - rise_at[head] == 80 && position == 38) begin
      found = 1'b1;
      return;
    end
    high_before = high;
  end
endtask

task automatic watch_designated_alone(input int unsigned designated, output int unsigned wrong);
  bit [15:0] high;
  wrong = 0;
  do begin
    @(negedge clk);
    high = phase_en & phase_pwm;
    if (high != 16'(1) << designated) begin
      wrong++;
      if (wrong <= 4)
        $display(
            "waiting head: phases %h high in cycle %0d of the window of phase %0d",
            high,
            window_position(),
            designated
        );
    end
  end while (window_position() != 63);
endtask

task automatic test_waiting_head();
  int unsigned        waited;
  int unsigned        designated;
  int unsigned        wrong;
  int unsigned        first;
  bit                 found;
  logic        [31:0] limits_before;
  logic        [31:0] limits_after;
  logic        [31:0] status;
  do_reset();
  reg_write(ADDR_KP1, 32'd40000);
  reg_write(ADDR_KI1, 32'd0);
  reg_write(ADDR_KD1, 32'd0);
  reg_write(ADDR_DFILT1, 32'd0);
  reg_write(ADDR_BANK, 32'd1);
  set_timing(2, 31, 80);
  reg_write(ADDR_BOOST_CFG, 32'd100);
  reg_write(ADDR_BOOST_TIME, (32'd200 << 16) | 32'd40);
  set_phases(3);
  vadc_offset = 1;
  start_running(0);
  send_target(12'd3000, 3'd7, waited);
  wait_cycles(PeriodCycles);
  vadc_value = -10'sd45;
  reg_write(ADDR_CTRL, 32'h1);
  vadc_offset = 13;

  // One drop, step and boost for each window
  for (int window = 0; window < 8; window++) begin
    wait_cycles(2 * PeriodCycles);
    first = (2 * window + 11) % NumPhases;
    wait_slot_cycle(first, 0);
    fork
      begin
        vadc_value = -10'sd3;
        wait_cycles(SlotCycles);
        vadc_value = -10'sd45;
        wait_cycles(SlotCycles);
        vadc_value = -10'sd60;
        do @(posedge clk); while (!model.s.boost);
        vadc_value = -10'sd45;
        if (window_position() != 48)
          tb_error($sformatf("waiting head: boost from cycle %0d of a window", window_position()));
      end
      wait_head_cut(4 * 64, found, designated);
    join
    if (!found) begin
      tb_error($sformatf("waiting head: no head cut at MAX_ON after the boost in slot %0d",
                         (first + 2) % NumPhases));
      continue;
    end

    // Cut to window end
    fork
      begin
        reg_write(ADDR_IRQ_STS, 32'h80);
        reg_read(ADDR_CNT_LIMIT, limits_before);
        do @(posedge clk); while (window_position() != 56);
        reg_read(ADDR_IRQ_STS, status);
        reg_read(ADDR_CNT_LIMIT, limits_after);
      end
      watch_designated_alone(designated, wrong);
    join
    $display("waiting head: phase %0d alone to the window end, CNT_LIMIT %0d to %0d", designated,
             limits_before, limits_after);
    if (wrong != 0)
      tb_error($sformatf(
               "waiting head: %0d cycles with other phases than D = %0d high", wrong, designated));
    if (status[7] || limits_after != limits_before)
      tb_error($sformatf(
               "waiting head: a new stretch of limited cycles after the cut in the window of phase %0d",
               designated
               ));
  end
  wait_cycles(PeriodCycles);
  check_modulator_counters();
endtask

// RUNS AT THE DUTY LIMIT OF MAX_ON
// The limits come from +limit_min_on, +limit_min_off and +limit_max_on, the
// phase count from +limit_nph, and the held command (14 bits) from +limit_to,
// by default the duty limit. A step trial stops the loop, runs +limit_from
// for three periods and writes +limit_to with its access cycle at one of the
// points below. With +limit_from=0 the loop is started on +limit_to by
// CTRL.EN at that point instead. +limit_trials points are taken in turn, the
// first being cycle 0 of slot 0, or those of +limit_at, a list of slot.cycle
// pairs such as 9.12,15.12. The audit of tb_top_checks checks the run
// from the step on and +limit_periods periods from the second whole period
// after it, every period against N d exactly, or as a bound with
// +limit_bound, with +limit_count the count in every cycle, and with
// +limit_exact every pulse, count and rotation.
// +limit_model audits the model's pins instead of the block's.
localparam int unsigned LimitPoints = 8;
localparam int unsigned LimitSlots[LimitPoints] = '{0, 1, 2, 3, 6, 9, 12, 15};
localparam int unsigned LimitCycles[LimitPoints] = '{0, 0, 12, 24, 0, 12, 24, 12};

typedef struct {
  int unsigned       nph;
  int unsigned       min_on;
  int unsigned       min_off;
  int unsigned       max_on;
  int unsigned       limit;     // duty limit, 14 bits
  int unsigned       to;
  int unsigned from;
  int unsigned       k;
  int unsigned       periods;
  int unsigned       trials;
  bit                bound;
  bit                exact;
  bit                count;
  bit                cut_late;  // the rule after a cut only from the second whole period on
  int unsigned       slots[$];
  int unsigned       cycles[$];
} limit_case_t;

// Step points of +limit_at, or the fixed ones
function automatic void limit_points(ref limit_case_t c);
  string       list;
  string       item;
  int unsigned slot;
  int unsigned cycle;
  int          start;
  c.slots.delete();
  c.cycles.delete();
  if (!$value$plusargs("limit_at=%s", list)) begin
    for (int i = 0; i < LimitPoints; i++) begin
      c.slots.push_back(LimitSlots[i]);
      c.cycles.push_back(LimitCycles[i]);
    end
    return;
  end
  start = 0;
  for (int i = 0; i <= list.len(); i++) begin
    if (i < list.len() && list[i] != ",") continue;
    item = list.substr(start, i - 1);
    start = i + 1;
    if ($sscanf(item, "%d.%d", slot, cycle) != 2 || slot >= NumPhases || cycle >= SlotCycles) begin
      tb_error($sformatf("+limit_at: no slot.cycle in '%s'", item));
      continue;
    end
    c.slots.push_back(slot);
    c.cycles.push_back(cycle);
  end
  if (c.slots.size() == 0) tb_error("+limit_at: no step point");
endfunction

function automatic limit_case_t limit_case();
  limit_case_t c;
  c.nph = 2;
  c.min_on = 3;
  c.min_off = 0;
  c.max_on = 256;
  c.from = 134;
  c.periods = 16;
  c.trials = 1;
  void'($value$plusargs("limit_nph=%d", c.nph));
  void'($value$plusargs("limit_min_on=%d", c.min_on));
  void'($value$plusargs("limit_min_off=%d", c.min_off));
  void'($value$plusargs("limit_max_on=%d", c.max_on));
  void'($value$plusargs("limit_from=%d", c.from));
  void'($value$plusargs("limit_periods=%d", c.periods));
  c.limit = hm_duty_limit(c.max_on, c.min_off) >> 4;
  c.to = c.limit;
  void'($value$plusargs("limit_to=%d", c.to));
  c.k = c.to >> (14 - c.nph);
  c.bound = $test$plusargs("limit_bound");
  c.exact = $test$plusargs("limit_exact");
  c.count = c.exact || $test$plusargs("limit_count");
  c.cut_late = 1'b0;
  limit_points(c);
  if ($test$plusargs("limit_at=")) c.trials = c.slots.size();
  void'($value$plusargs("limit_trials=%d", c.trials));
  if (c.trials > c.slots.size()) c.trials = c.slots.size();
  return c;
endfunction

// Under +limit_model the block is not compared, so the audit alone decides
task automatic limit_source();
  limit_on_model = $test$plusargs("limit_model");
  if (!limit_on_model) return;
  compare_on = 1'b0;
  check_count_on = 1'b0;
  check_command_on = 1'b0;
  check_timing = 1'b0;
  check_fault_safety = 1'b0;
endtask

// Audits from `cut_from` on, and from the second whole period after it
// for `periods` periods
task automatic limit_audit(input limit_case_t c, input longint cut_from, input string what,
                           output int unsigned errors);
  longint period_start;
  longint from;
  longint pulse;
  period_start = longint'(cycle_count) - (model.s.slot * SlotCycles + model.s.cycle);
  if (period_start > cut_from) period_start -= PeriodCycles;
  from  = period_start + 2 * PeriodCycles;
  pulse = (c.to < c.max_on * 32) ? c.to : c.max_on * 32;
  start_limit_audit(c.k, c.max_on, pulse, longint'(c.to) << c.nph, !c.bound, c.exact, c.count,
                    c.cut_late ? from : cut_from, from);
  do @(posedge clk); while (longint'(cycle_count) < from + c.periods * PeriodCycles + 2);
  errors = finish_limit_audit(what);
endtask

task automatic test_limit_step();
  limit_case_t c;
  int unsigned errors;
  int unsigned failed;
  longint      access;
  string       what;
  c = limit_case();
  limit_source();
  do_reset();
  reg_write(ADDR_CTRL, 32'h2);
  set_timing(c.min_on, c.min_off, c.max_on);
  reg_write(ADDR_PHASES, c.nph);
  apply_and_wait();
  vadc_value = 10'sd0;
  vadc_auto = 1'b1;
  iadc_auto = 1'b1;
  failed = 0;
  for (int i = 0; i < c.trials; i++) begin
    what = (c.from == 0) ? $sformatf(
        "%0d phases, TIMING %0d/%0d/%0d, started on %0d in cycle %0d of slot %0d",
        1 << c.nph,
        c.min_on,
        c.min_off,
        c.max_on,
        c.to,
        c.cycles[i],
        c.slots[i]
    ) : $sformatf(
        "%0d phases, TIMING %0d/%0d/%0d, %0d to %0d in cycle %0d of slot %0d",
        1 << c.nph,
        c.min_on,
        c.min_off,
        c.max_on,
        c.from,
        c.to,
        c.cycles[i],
        c.slots[i]
    );
    reg_write(ADDR_CTRL, 32'h2);
    wait_cycles(SlotCycles);
    if (c.from == 0) begin
      reg_write(ADDR_MANUAL_DUTY, 16 * c.to);
      wait_cycles(SlotCycles);
      write_in_cycle(ADDR_CTRL, 32'h3, c.slots[i], c.cycles[i]);
    end else begin
      reg_write(ADDR_MANUAL_DUTY, 16 * c.from);
      reg_write(ADDR_CTRL, 32'h3);
      wait_cycles(3 * PeriodCycles);
      write_in_cycle(ADDR_MANUAL_DUTY, 16 * c.to, c.slots[i], c.cycles[i]);
    end
    access = longint'(cycle_count);
    limit_audit(c, access, what, errors);
    if (errors != 0) failed++;
  end
  $display("limit runs: %0d of %0d trials with errors", failed, c.trials);
  if (!limit_on_model) check_modulator_counters();
endtask

// The loop on bank 1 with kp alone holds +limit_to (the duty limit by
// default): the manual issue loads the integrator with it, and a rail sample
// of 0 at the target leaves no error. A sample of -120 then starts a boost of
// +limit_boost cycles and is clamped at the duty limit, so the command stays
// at or near the limit. Each trial starts its boost in another slot and
// cycle, and the audit starts when the boost ends. The phases that the boost
// raised reach MAX_ON together, and where no other phase is free the
// repaired set raises spent ones to keep the count (its step 4), so the rule
// after a cut is checked from the second whole period on, with the rest.
// With +limit_at the boost comes into force in that cycle of that slot, and
// +limit_cut_early checks the rule after a cut from the boost end on.
// +limit_dip=D with +limit_dip_at=S1.C1,S2.C2 then sets manual mode with D by
// a CTRL write in cycle C1 of slot S1 after the boost and writes +limit_to
// back in cycle C2 of slot S2, and the audit starts at that second write.
task automatic test_limit_boost();
  limit_case_t        c;
  int unsigned        boost_cycles = 96;
  int unsigned        errors;
  int unsigned        failed;
  int unsigned        waited;
  int unsigned        ramp_waits;
  logic        [31:0] ramp;
  longint             boost_end;
  string              what;
  bit                 boost_at;
  bit                 dip;
  int unsigned        dip_duty;
  int unsigned        dip_slot[2];
  int unsigned        dip_cycle[2];
  int unsigned        sample;
  string              dip_at;
  c = limit_case();
  c.cut_late = !$test$plusargs("limit_cut_early");
  void'($value$plusargs("limit_boost=%d", boost_cycles));
  boost_at = $test$plusargs("limit_at=");
  dip = $value$plusargs("limit_dip=%d", dip_duty);
  if (dip) begin
    if (!$value$plusargs("limit_dip_at=%s", dip_at) ||
        $sscanf(dip_at, "%d.%d,%d.%d", dip_slot[0], dip_cycle[0], dip_slot[1], dip_cycle[1]) != 4)
      tb_error("+limit_dip_at: two slot.cycle points expected");
  end
  limit_source();
  do_reset();
  reg_write(ADDR_KP1, 32'd40000);
  reg_write(ADDR_KI1, 32'd0);
  reg_write(ADDR_KD1, 32'd0);
  reg_write(ADDR_DFILT1, 32'd0);
  reg_write(ADDR_BANK, 32'd1);
  set_timing(c.min_on, c.min_off, c.max_on);
  reg_write(ADDR_PHASES, c.nph);
  apply_and_wait();
  reg_write(ADDR_BOOST_CFG, 32'd100);
  reg_write(ADDR_BOOST_TIME, (32'd200 << 16) | boost_cycles);
  start_running(16 * c.to);
  send_target(12'd3000, 3'd7, waited);

  // The ramp reaches the target before the loop takes over, so a sample of 0
  // leaves no error
  ramp_waits = 0;
  do begin
    wait_cycles(SlotCycles);
    reg_read(ADDR_RAMP, ramp);
    ramp_waits++;
  end while (ramp[31] && ramp_waits < 1000);
  if (ramp[31]) tb_error("the ramp did not reach the target");
  reg_write(ADDR_CTRL, 32'h1);
  wait_cycles(4 * PeriodCycles);
  reg_expect(ADDR_DUTY, c.to);
  failed = 0;
  for (int i = 0; i < c.trials; i++) begin
    // Later in the slot at every trial, so no sample comes early
    // The boost is in force three cycles after its sample
    if (boost_at) begin
      sample = (c.slots[i] * SlotCycles + c.cycles[i] + PeriodCycles - 3) % PeriodCycles;
      vadc_offset = sample % SlotCycles;
      sample = (sample + PeriodCycles - 2) % PeriodCycles;
      wait_slot_cycle(sample / SlotCycles, sample % SlotCycles);
    end else begin
      vadc_offset = 2 + 3 * i;
      wait_slot_cycle(c.slots[i], 0);
    end
    vadc_value = -10'sd120;
    do @(posedge clk); while (!model.s.boost);
    vadc_value = 10'sd0;
    what = $sformatf(
        "%0d phases, TIMING %0d/%0d/%0d, command %0d, boost from cycle %0d of slot %0d",
        1 << c.nph,
        c.min_on,
        c.min_off,
        c.max_on,
        c.to,
        model.s.cycle,
        model.s.slot
    );
    if (dip) reg_write(ADDR_MANUAL_DUTY, 16 * dip_duty);
    do @(posedge clk); while (model.s.boost);
    boost_end = longint'(cycle_count);
    if (dip) begin
      write_in_cycle(ADDR_CTRL, 32'h3, dip_slot[0], dip_cycle[0]);
      write_in_cycle(ADDR_MANUAL_DUTY, 16 * c.to, dip_slot[1], dip_cycle[1]);
      boost_end = longint'(cycle_count);
      what = $sformatf("%s, %0d in cycle %0d of slot %0d and back in cycle %0d of slot %0d", what,
                       dip_duty, dip_cycle[0], dip_slot[0], dip_cycle[1], dip_slot[1]);
    end
    limit_audit(c, boost_end, what, errors);
    if (errors != 0) failed++;

    // Back to the loop for the next boost
    if (dip) begin
      reg_write(ADDR_CTRL, 32'h1);
      wait_cycles(2 * PeriodCycles);
    end
    wait_cycles(PeriodCycles);
  end
  $display("limit runs: %0d of %0d trials with errors", failed, c.trials);
  reg_expect(ADDR_DUTY, c.to);
  if (!limit_on_model) check_modulator_counters();
endtask


task automatic run_test(input string name);
  case (name)
    "reg_reset": test_reg_reset();
    "reg_access": test_reg_access();
    "apply": test_apply();
    "counters": test_counters();
    "reset": test_reset();
    "target": test_target();
    "samples": test_samples();
    "fault_ov": test_fault_ov();
    "fault_uv": test_fault_uv();
    "fault_stage": test_fault_stage();
    "fault_oc": test_fault_oc();
    "fault_sense": test_fault_sense();
    "fault_fine_pending": test_fault_fine_pending();
    "fault_mixed": test_fault_mixed();
    "counter_saturation": test_counter_saturation();
    "manual_steady": test_manual_steady();
    "manual_boundary": test_manual_boundary();
    "manual_zero": test_manual_zero();
    "manual_runt": test_manual_runt();
    "manual_random": test_manual_random();
    "manual_late_write": test_manual_late_write();
    "shed_trim": test_shed_trim();
    "oc_designated": test_oc_designated();
    "oc_low": test_oc_low();
    "late_apply": test_late_apply();
    "boost_step": test_boost_step();
    "fault_restart_loop": test_fault_restart_loop();
    "random_traffic": test_random_traffic();
    "manual_start_wait": test_manual_start_wait();
    "top_tail16": test_top_tail16();
    "top_tail8": test_top_tail8();
    "loop_shed_fault": test_loop_shed_fault();
    "walk": test_walk();
    "start_wait_dither": test_start_wait_dither();
    "strobe_meet": test_strobe_meet();
    "limit_at_max_on": test_limit_at_max_on();
    "cross_constant": test_cross_constant();
    "constant_starts": test_constant_starts();
    "residue_walk": test_residue_walk();
    "runt_max_on": test_runt_max_on();
    "runt_settled_step": test_runt_settled_step();
    "kstep_manual": test_kstep_manual();
    "kstep_loop": test_kstep_loop();
    "passed_phase": test_passed_phase();
    "shed_window": test_shed_window();
    "count_rise_shed": test_count_rise_shed();
    "count_rise_boost": test_count_rise_boost();
    "count_rise_held": test_count_rise_held();
    "count_rise_boost_mid": test_count_rise_boost_mid();
    "count_rise_zero": test_count_rise_zero();
    "max_on_together": test_max_on_together();
    "count_hold": test_count_hold();
    "waiting_head": test_waiting_head();
    "limit_step": test_limit_step();
    "limit_boost": test_limit_boost();
    default: tb_error($sformatf("unknown test %s", name));
  endcase
  wait_cycles(20);
endtask
