module en_get_plan (
    input wire clk,
    input wire rst_n,

    // request
    input  wire        plan_valid,
    output wire        plan_ready,
    input  wire [ 4:0] plan_k,
    input  wire [ 2:0] plan_m,
    input  wire [ 2:0] plan_l,
    input  wire [63:0] plan_support,
    input  wire [19:0] plan_erased,

    // result
    output wire        res_valid,
    input  wire        res_ready,
    output reg         res_unrecoverable,
    output reg  [ 3:0] res_rows,
    output reg  [19:0] res_survivors
);

  // verilator lint_off UNUSEDPARAM
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // plan states
  localparam [2:0] P_IDLE = 3'd0;
  localparam [2:0] P_LOAD = 3'd1;
  localparam [2:0] P_LOCAL = 3'd2;
  localparam [2:0] P_SOLVE = 3'd3;
  localparam [2:0] P_DONE = 3'd4;
  localparam [2:0] P_RES = 3'd5;

  localparam [1:0] STEP_LAST = 2'd3;

  integer i;
  integer r;

  reg [2:0] plan_state;
  reg [1:0] plan_step;

  // request as taken
  reg [4:0] plan_k_s1;
  reg [2:0] plan_m_s1;
  reg [2:0] plan_l_s1;
  reg [63:0] plan_support_s1;
  reg [19:0] plan_erased_s1;
  wire [63:0] erased_all_s1 = {44'd0, plan_erased_s1};

  // decoded request
  reg [15:0] plan_data_s2;
  reg [63:0] plan_support_s2;
  reg [3:0] plan_live_s2;
  reg [3:0] plan_local_s2;
  reg [1:0] plan_first_s2;

  // rows chosen so far
  reg [3:0] plan_rows;
  reg [15:0] plan_repaired;
  reg [15:0] plan_cover;
  reg [4:0] plan_left;

  // step 1, one local row per step, with a quarter of the erased data shards counted
  wire [15:0] local_support = plan_support_s2[16*plan_step+:16];
  wire [15:0] local_hit = local_support & plan_data_s2;
  wire local_single = local_hit != 16'd0 && (local_hit & (local_hit - 16'd1)) == 16'd0;
  wire local_take = plan_local_s2[plan_step] && plan_live_s2[plan_step] && local_single &&
      (local_hit & plan_repaired) == 16'd0;
  wire [3:0] local_quarter = plan_data_s2[4*plan_step+:4];
  wire [4:0] local_count = {4'd0, local_quarter[0]} + {4'd0, local_quarter[1]} +
      {4'd0, local_quarter[2]} + {4'd0, local_quarter[3]};

  // step 2, rows in the order l to m - 1, then 0 to l - 1
  // The row index wraps modulo 4 and is below m, so the subtraction needs only its low bits.
  wire [2:0] solve_sum = {1'b0, plan_first_s2} + {1'b0, plan_step};
  wire [1:0] solve_row = solve_sum[1:0] - (solve_sum >= plan_m_s1 ? plan_m_s1[1:0] : 2'd0);
  wire [15:0] solve_support = plan_support_s2[16*solve_row+:16];
  wire [15:0] solve_rest = plan_data_s2 & ~plan_repaired;
  wire solve_take = {1'b0, plan_step} < plan_m_s1 && plan_live_s2[solve_row] &&
      !plan_rows[solve_row] && (solve_support & solve_rest) != 16'd0 && plan_left != 5'd0;

  // step 3, survivors
  wire done_unrec = plan_left != 5'd0;
  wire [19:0] done_parity = {16'd0, plan_rows} << plan_k_s1;
  wire [19:0] done_data = {4'd0, plan_cover & ~plan_data_s2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_state <= P_IDLE;
      plan_step  <= 2'd0;
    end else begin
      case (plan_state)
        P_IDLE: begin
          if (plan_valid) plan_state <= P_LOAD;
        end
        P_LOAD: begin
          plan_step  <= 2'd0;
          plan_state <= P_LOCAL;
        end
        P_LOCAL: begin
          plan_step <= plan_step + 2'd1;
          if (plan_step == STEP_LAST) plan_state <= P_SOLVE;
        end
        P_SOLVE: begin
          plan_step <= plan_step + 2'd1;
          if (plan_step == STEP_LAST) plan_state <= P_DONE;
        end
        P_DONE:  plan_state <= P_RES;
        P_RES: begin
          if (res_ready) plan_state <= P_IDLE;
        end
        default: plan_state <= P_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (plan_state == P_IDLE) begin
      plan_k_s1       <= plan_k;
      plan_m_s1       <= plan_m;
      plan_l_s1       <= plan_l;
      plan_support_s1 <= plan_support;
      plan_erased_s1  <= plan_erased;
    end

    if (plan_state == P_LOAD) begin
      for (i = 0; i < EN_K_MAX; i = i + 1) begin
        plan_data_s2[i] <= plan_erased_s1[i] && i < plan_k_s1;
        for (r = 0; r < EN_M_MAX; r = r + 1) begin
          plan_support_s2[16*r+i] <= plan_support_s1[16*r+i] && i < plan_k_s1 && r < plan_m_s1;
        end
      end
      for (r = 0; r < EN_M_MAX; r = r + 1) begin
        plan_live_s2[r]  <= r < plan_m_s1 && !erased_all_s1[{1'b0, plan_k_s1}+r[5:0]];
        plan_local_s2[r] <= r < plan_l_s1;
      end
      plan_first_s2 <= plan_l_s1 < plan_m_s1 ? plan_l_s1[1:0] : 2'd0;
      plan_rows     <= 4'd0;
      plan_repaired <= 16'd0;
      plan_cover    <= 16'd0;
      plan_left     <= 5'd0;
    end

    // the count may wrap below zero before its last quarter is added
    if (plan_state == P_LOCAL) begin
      plan_left <= plan_left + local_count - {4'd0, local_take};
      if (local_take) begin
        plan_rows[plan_step] <= 1'b1;
        plan_repaired        <= plan_repaired | local_hit;
        plan_cover           <= plan_cover | local_support;
      end
    end

    if (plan_state == P_SOLVE && solve_take) begin
      plan_left            <= plan_left - 5'd1;
      plan_rows[solve_row] <= 1'b1;
      plan_cover           <= plan_cover | solve_support;
    end

    if (plan_state == P_DONE) begin
      res_unrecoverable <= done_unrec;
      res_rows          <= done_unrec ? 4'd0 : plan_rows;
      res_survivors     <= done_unrec ? 20'd0 : done_parity | done_data;
    end
  end

  assign plan_ready = plan_state == P_IDLE;
  assign res_valid  = plan_state == P_RES;

endmodule
