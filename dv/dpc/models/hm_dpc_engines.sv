// Accelerator engines: operation queues, ready counts, issue classes and supply current.
module hm_dpc_engines #(
    parameter int unsigned NUM_ENGINES = 32,
    parameter int unsigned READY_BITS  = 2,
    parameter int unsigned CLASS_BITS  = 2,
    parameter int unsigned QUEUE_DEPTH = 64,
    parameter int unsigned OP_CYCLES   = 2,     // cycles an operation draws its current
    parameter real         STATIC_A    = 100.0
) (
    input logic clk_i,

    input  logic [NUM_ENGINES-1:0]                 grant_i,
    output logic [NUM_ENGINES-1:0][READY_BITS-1:0] ready_o,
    output logic [NUM_ENGINES-1:0][CLASS_BITS-1:0] class_o,

    output real load_a_o
);

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned NumClasses = 1 << CLASS_BITS;
  localparam int unsigned ReadyMax = (1 << READY_BITS) - 1;

  typedef enum int {
    WORK_IDLE,     // only operations added by add_ops
    WORK_BACKLOG,  // refilled to a fixed depth every cycle
    WORK_RANDOM    // one arrival with a given probability every cycle
  } work_e;

  // WORKLOAD SETTINGS
  work_e           work           [NUM_ENGINES];
  int unsigned     backlog        [NUM_ENGINES];
  int unsigned     arrival_permil [NUM_ENGINES];
  int              fixed_class    [NUM_ENGINES];  // -1 draws a class for every operation
  real             class_current_a[NumClasses];

  // QUEUES
  int unsigned     pending        [NUM_ENGINES];
  int unsigned     head           [NUM_ENGINES];
  logic            [CLASS_BITS-1:0] queue[NUM_ENGINES][QUEUE_DEPTH];
  int unsigned     add_request    [NUM_ENGINES];
  int unsigned     add_taken      [NUM_ENGINES];
  int              add_class      [NUM_ENGINES];

  // STATISTICS
  longint unsigned grants         [NUM_ENGINES];
  longint unsigned issued_class   [NumClasses];
  longint unsigned total_grants;
  int unsigned     empty_grants;  // grants to an engine with nothing ready
  int unsigned     lost_arrivals;  // arrivals refused by a full queue
  real             current_ring   [OP_CYCLES];
  int unsigned     ring_slot;

  initial begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      work[e] = WORK_IDLE;
      backlog[e] = 0;
      arrival_permil[e] = 0;
      fixed_class[e] = 0;
      pending[e] = 0;
      head[e] = 0;
      add_request[e] = 0;
      add_taken[e] = 0;
      add_class[e] = 0;
      grants[e] = 0;
    end
    class_current_a = '{2.0, 4.0, 6.0, 8.0};
    for (int c = 0; c < NumClasses; c++) issued_class[c] = 0;
    for (int k = 0; k < OP_CYCLES; k++) current_ring[k] = 0.0;
    ring_slot = 0;
    total_grants = 0;
    empty_grants = 0;
    lost_arrivals = 0;
    load_a_o = STATIC_A;
  end

  // WORKLOAD TASKS
  // Settings take effect at the first rising edge after the call. Tests call
  // them away from the rising edge, so no simulator order decides the cycle.
  task automatic set_idle(input int unsigned e);
    work[e] = WORK_IDLE;
  endtask

  task automatic set_backlog(input int unsigned e, input int unsigned depth);
    work[e] = WORK_BACKLOG;
    backlog[e] = depth;
  endtask

  task automatic set_random(input int unsigned e, input int unsigned permil);
    work[e] = WORK_RANDOM;
    arrival_permil[e] = permil;
  endtask

  task automatic set_class(input int unsigned e, input int op_class);
    fixed_class[e] = op_class;
  endtask

  task automatic add_ops(input int unsigned e, input int unsigned count, input int op_class = -2);
    add_request[e] += count;
    add_class[e] = (op_class == -2) ? fixed_class[e] : op_class;
  endtask

  function automatic int unsigned queue_depth(input int unsigned e);
    return pending[e];
  endfunction

  function automatic logic [CLASS_BITS-1:0] draw_class(input int e, input int request);
    if (request >= 0) return CLASS_BITS'(request);
    if (fixed_class[e] >= 0) return CLASS_BITS'(fixed_class[e]);
    return CLASS_BITS'($urandom);
  endfunction

  // READY AND CLASS
  // The ready count leaves out the operation issued in this cycle, so it
  // follows grant_i within the cycle.
  always_comb begin
    for (int e = 0; e < NUM_ENGINES; e++) begin
      int unsigned left;
      left = (grant_i[e] && pending[e] > 0) ? pending[e] - 1 : pending[e];
      ready_o[e] = READY_BITS'((left > ReadyMax) ? ReadyMax : left);
      class_o[e] = pending[e] > 0 ? queue[e][head[e]] : '0;
    end
  end

  // ISSUE AND ARRIVALS
  // Queues, heads and counts change in the nonblocking region only, so the
  // block samples ready_o and class_o of the cycle that ends at this edge.
  always @(posedge clk_i) begin
    real issue_current;
    issue_current = 0.0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      int unsigned depth;
      int unsigned first;
      int unsigned count;
      int unsigned arrivals;
      depth = pending[e];
      first = head[e];

      // Issue
      if (grant_i[e] === 1'b1) begin
        grants[e]++;
        total_grants++;
        if (depth == 0) begin
          empty_grants++;
        end else begin
          issued_class[queue[e][first]]++;
          issue_current += class_current_a[queue[e][first]];
          first = (first + 1) % QUEUE_DEPTH;
          depth--;
        end
      end

      // Arrivals
      count = add_request[e] - add_taken[e];
      add_taken[e] = add_request[e];
      arrivals = 0;
      for (int k = 0; k < int'(count); k++) begin
        if (depth + arrivals < QUEUE_DEPTH) begin
          queue[e][(first+depth+arrivals)%QUEUE_DEPTH] <= draw_class(e, add_class[e]);
          arrivals++;
        end else begin
          lost_arrivals++;
        end
      end
      case (work[e])
        WORK_BACKLOG: begin
          while (depth + arrivals < backlog[e] && depth + arrivals < QUEUE_DEPTH) begin
            queue[e][(first+depth+arrivals)%QUEUE_DEPTH] <= draw_class(e, -1);
            arrivals++;
          end
        end
        WORK_RANDOM: begin
          if (($urandom % 1000) < arrival_permil[e]) begin
            if (depth + arrivals < QUEUE_DEPTH) begin
              queue[e][(first+depth+arrivals)%QUEUE_DEPTH] <= draw_class(e, -1);
              arrivals++;
            end else begin
              lost_arrivals++;
            end
          end
        end
        default: ;
      endcase
      depth += arrivals;
      pending[e] <= depth;
      head[e] <= first;
    end

    // Supply current: every operation draws its class current for OP_CYCLES cycles
    current_ring[ring_slot] = issue_current;
    ring_slot = (ring_slot + 1) % OP_CYCLES;
    begin
      real total;
      total = STATIC_A;
      for (int k = 0; k < OP_CYCLES; k++) total += current_ring[k];
      load_a_o <= total;
    end
  end

endmodule
