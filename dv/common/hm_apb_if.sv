// APB4 requester for the testbenches, with checks of the zero-wait-state slave protocol.
interface hm_apb_if #(
    parameter int unsigned ADDR_BITS = 12,
    parameter int unsigned DATA_BITS = 32,
    parameter int unsigned MAX_WAIT  = 16
) (
    input logic clk_i,
    input logic rst_ni
);

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned STRB_BITS = DATA_BITS / 8;

  // SIGNALS
  logic                            psel;
  logic                            penable;
  logic                            pwrite;
  logic            [ADDR_BITS-1:0] paddr;
  logic            [DATA_BITS-1:0] pwdata;
  logic            [STRB_BITS-1:0] pstrb;
  logic            [          2:0] pprot;
  logic            [DATA_BITS-1:0] prdata;
  logic                            pready;
  logic                            pslverr;

  // DRIVER SETTINGS
  // The slave is specified with zero wait states, so a wait state is an error
  // unless a test turns the check off (for example around reset).
  bit                              zero_wait_check = 1'b1;
  bit                              random_prot = 1'b1;
  bit                              idle_random = 1'b1;  // drive noise on the bus while idle

  // LAST TRANSFER
  bit                              last_slverr;
  bit                              last_aborted;  // reset arrived during the transfer
  int unsigned                     last_waits;
  int unsigned                     protocol_errors;
  longint unsigned                 transfers;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    protocol_errors = 0;
    transfers = 0;
  end

  // IDLE BUS
  // Address, data and strobes carry noise between transfers, because the slave
  // must ignore them while psel is low.
  task automatic drive_idle();
    psel <= 1'b0;
    penable <= 1'b0;
    if (idle_random) begin
      pwrite <= 1'($urandom);
      paddr  <= ADDR_BITS'($urandom);
      pwdata <= DATA_BITS'($urandom);
      pstrb  <= STRB_BITS'($urandom);
      pprot  <= 3'($urandom);
    end
  endtask

  // ONE TRANSFER
  // Requests change just after a rising edge and responses are taken on the
  // falling edge of the access cycle, so the requester is race free in every
  // simulator. A transfer called in the time step where the previous one
  // completed follows it back to back, with no idle cycle.
  realtime last_end = -1.0;
  bit busy = 1'b0;

  task automatic transfer(input logic [ADDR_BITS-1:0] addr, input logic write,
                          input logic [DATA_BITS-1:0] wdata, input logic [STRB_BITS-1:0] strb,
                          output logic [DATA_BITS-1:0] rdata, output logic slverr);
    int unsigned waits;

    busy = 1'b1;
    rdata = '0;
    slverr = 1'b0;
    last_aborted = 1'b0;
    waits = 0;

    // Setup phase
    if ($realtime != last_end) @(posedge clk_i);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= write ? wdata : DATA_BITS'($urandom);
    pstrb <= write ? strb : STRB_BITS'(0);
    pprot <= random_prot ? 3'($urandom) : 3'b000;

    // Access phase
    @(posedge clk_i);
    penable <= 1'b1;

    // Response
    forever begin
      @(negedge clk_i);
      if (!rst_ni) begin
        last_aborted = 1'b1;
        break;
      end
      if (pready === 1'b1) break;
      if (pready !== 1'b0) begin
        $error("APB: pready is %b in the access phase at 0x%0h", pready, addr);
        protocol_errors++;
      end
      waits++;
      if (waits > MAX_WAIT) begin
        $error("APB: no pready after %0d wait states at 0x%0h", waits, addr);
        protocol_errors++;
        last_aborted = 1'b1;
        break;
      end
      @(posedge clk_i);
    end

    if (waits != 0 && zero_wait_check && !last_aborted) begin
      $error("APB: %0d wait states at 0x%0h", waits, addr);
      protocol_errors++;
    end

    if (!last_aborted) begin
      rdata  = prdata;
      slverr = pslverr;
      if ($isunknown(pslverr) || (!write && $isunknown(prdata))) begin
        $error("APB: unknown response at 0x%0h (pslverr %b, prdata %h)", addr, pslverr, prdata);
        protocol_errors++;
      end
      transfers++;
    end

    // Completing edge. The bus goes idle just after the edge unless the next
    // transfer has started in this time step, so no signal gets two
    // nonblocking writes in one time step.
    @(posedge clk_i);
    last_end = $realtime;
    last_slverr = slverr;
    last_waits = waits;
    busy = 1'b0;
    fork
      begin
        #0.001;
        if (!busy) drive_idle();
      end
    join_none
  endtask

  // REQUESTER TASKS
  task automatic apb_write(input logic [ADDR_BITS-1:0] addr, input logic [DATA_BITS-1:0] data,
                           input logic [STRB_BITS-1:0] strb = '1);
    logic [DATA_BITS-1:0] unused_rdata;
    logic                 slverr;
    transfer(addr, 1'b1, data, strb, unused_rdata, slverr);
  endtask

  task automatic apb_write_err(input logic [ADDR_BITS-1:0] addr, input logic [DATA_BITS-1:0] data,
                               input logic [STRB_BITS-1:0] strb, output logic slverr);
    logic [DATA_BITS-1:0] unused_rdata;
    transfer(addr, 1'b1, data, strb, unused_rdata, slverr);
  endtask

  task automatic apb_read(input logic [ADDR_BITS-1:0] addr, output logic [DATA_BITS-1:0] data,
                          output logic slverr);
    transfer(addr, 1'b0, '0, '0, data, slverr);
  endtask

  task automatic idle_cycles(input int unsigned cycles);
    repeat (cycles) @(posedge clk_i);
  endtask

  // PROTOCOL CHECKS
  // Requester side: these guard the driver and any test that drives the bus itself.
  apb_enable_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(penable) |-> $past(psel) && psel)
  else $error("APB: penable rose without a setup phase");

  apb_stable_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel && penable && !pready |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else $error("APB: request changed during wait states");

  apb_enable_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel && penable && !pready |=> penable)
  else $error("APB: penable dropped before pready");

  // Completer side
  apb_zero_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !zero_wait_check)
    psel && penable |-> pready)
  else $error("APB: wait state at 0x%0h", paddr);

  apb_response_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel && penable && pready |-> !$isunknown(
      pslverr
  ) && (pwrite || !$isunknown(
      prdata
  )))
  else $error("APB: unknown response at 0x%0h", paddr);

  // No transfer is accepted while the slave is in reset.
  apb_not_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> pready !== 1'b1)
  else $error("APB: pready high in reset");

endinterface
