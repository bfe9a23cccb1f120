module en_get_ctl_fin (
    input wire clk,
    input wire rst_n,

    // verify result, a scrub with parity straight from the record stage, or an early pass
    input  wire        ver_valid,
    output wire        ver_ready,
    input  wire        ver_slot,
    input  wire [19:0] ver_fail,
    input  wire        ver_err,
    input  wire        bypass_valid,
    input  wire        bypass_slot,
    input  wire        early_valid,
    input  wire        early_slot,
    output wire        idle,

    // job of the slot
    output reg          slot,
    input  wire [  3:0] info_job,
    input  wire [  4:0] info_k,
    input  wire [  2:0] info_m,
    input  wire [  2:0] info_l,
    input  wire [  2:0] info_profile,
    input  wire         info_scrub,
    input  wire         info_mig,
    input  wire [ 19:0] info_named,
    input  wire [  5:0] info_policy,
    input  wire [ 31:0] info_len,
    input  wire [ 63:0] info_ctime,
    input  wire [ 31:0] info_clen,
    input  wire [  1:0] info_tier,
    input  wire         info_fmt,
    input  wire [ 63:0] info_aux,
    input  wire [511:0] prof_support,
    input  wire [ 15:0] job_err,

    // slot table updates
    output wire        eval_valid,
    output wire        eval_dma,
    output wire        eval_unrec,
    output wire [19:0] eval_erase,
    output wire [19:0] eval_fail,
    output wire [19:0] eval_surv,
    output wire        mres_take,

    // repair plan
    output wire        plan_valid,
    output wire [ 4:0] plan_k,
    output wire [ 2:0] plan_m,
    output wire [ 2:0] plan_l,
    output reg  [63:0] plan_support,
    output wire [19:0] plan_erased,
    input  wire        res_valid,
    output wire        res_ready,
    input  wire        res_unrecoverable,
    input  wire [19:0] res_survivors,

    // decode queues
    input  wire pha_ready,
    input  wire phb_ready,
    output wire push_valid,
    output wire push_rs,
    output wire push_redo,
    output wire push_mask_wait,

    // early phase a start on the named erasures
    output wire early_go,
    output reg  early,

    // migrate admission to en_tier
    output wire        madm_valid,
    input  wire        madm_ready,
    output wire [ 3:0] madm_job,
    output wire [ 5:0] madm_policy,
    output wire [31:0] madm_len,
    output wire [63:0] madm_ctime,
    output wire [31:0] madm_clen,
    output wire [ 1:0] madm_tier,
    output wire        madm_fmt,
    output wire [63:0] madm_rec,
    input  wire        mres_valid,
    output wire        mres_ready,
    input  wire [ 7:0] mres_status
);

  // verilator lint_off UNUSEDPARAM
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  // verify result states
  localparam [2:0] F_IDLE = 3'd0;
  localparam [2:0] F_MASK = 3'd4;
  localparam [2:0] F_EVAL = 3'd1;
  localparam [2:0] F_PLAN = 3'd2;
  localparam [2:0] F_PUSH = 3'd3;
  localparam [2:0] F_MADM = 3'd5;
  localparam [2:0] F_MRES = 3'd6;

  integer i;

  reg [2:0] fin_state;
  reg [19:0] fin_fail;
  reg fin_err;
  reg [19:0] fin_mask;
  reg [19:0] fin_erase;
  reg [19:0] fin_data;
  reg [19:0] mask_next;
  reg fin_rs;
  reg [4:0] fin_count;
  wire fin_dma = fin_err || job_err[info_job];
  wire fin_unrec = !info_scrub && fin_count > {2'd0, info_m};
  wire fin_lost = (fin_erase & fin_data) != 20'd0;
  wire fin_push = fin_state == F_PUSH && !early && phb_ready && (!fin_rs || pha_ready);
  wire early_skip = fin_count > {2'd0, info_m} || !fin_lost;
  wire eval_plan = early ? !early_skip : !fin_dma && !fin_unrec && !info_scrub && fin_lost;
  wire plan_done = fin_state == F_PLAN && res_valid;

  always @(*) begin
    for (i = 0; i < EN_SHARDS; i = i + 1) begin
      mask_next[i] = i < {27'd0, info_k + {2'd0, info_m}};
    end
    fin_count = 5'd0;
    for (i = 0; i < EN_SHARDS; i = i + 1) begin
      fin_count = fin_count + {4'd0, fin_erase[i]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_state <= F_IDLE;
      early     <= 1'b0;
      slot      <= 1'b0;
    end else begin
      case (fin_state)
        F_IDLE: begin
          if (ver_valid) begin
            slot      <= ver_slot;
            fin_state <= F_MASK;
          end else if (bypass_valid) begin
            slot      <= bypass_slot;
            fin_state <= F_MASK;
          end else if (early_valid) begin
            slot      <= early_slot;
            early     <= 1'b1;
            fin_state <= F_MASK;
          end
        end
        F_MASK: fin_state <= F_EVAL;
        F_EVAL: begin
          // every result is taken before the stage goes idle, so the plan unit is always ready
          if (eval_plan) begin
            fin_state <= F_PLAN;
          end else if (early) begin
            early     <= 1'b0;
            fin_state <= F_IDLE;
          end else if (fin_dma || fin_unrec) begin
            fin_state <= F_IDLE;
          end else begin
            fin_state <= info_mig ? F_MADM : F_PUSH;
          end
        end
        // a migrate is planned before its admission, so an unrecoverable one allocates nothing
        F_PLAN: begin
          if (res_valid) begin
            if (res_unrecoverable) begin
              early     <= 1'b0;
              fin_state <= F_IDLE;
            end else begin
              fin_state <= info_mig && !early ? F_MADM : F_PUSH;
            end
          end
        end
        F_MADM: begin
          if (madm_ready) fin_state <= F_MRES;
        end
        F_MRES: begin
          if (mres_valid) fin_state <= mres_status == EN_ST_OK ? F_PUSH : F_IDLE;
        end
        F_PUSH: begin
          if (early) begin
            early     <= 1'b0;
            fin_state <= F_IDLE;
          end else if (fin_push) begin
            fin_state <= F_IDLE;
          end
        end
        default: fin_state <= F_IDLE;
      endcase
    end
  end

  // the supports come from the coefficient flops of en_rs across the chip, so the profile's
  // rows are registered here before they reach the plan. the profile is busy by now, which
  // keeps them from changing
  always @(posedge clk) begin
    if (fin_state == F_IDLE) begin
      fin_fail <= ver_valid ? ver_fail : 20'd0;
      fin_err  <= ver_valid && ver_err;
    end
    if (fin_state == F_MASK) begin
      fin_mask     <= mask_next;
      fin_erase    <= info_scrub ? 20'd0 : (info_named & mask_next) | fin_fail;
      fin_data     <= ~(20'hFFFFF << info_k);
      plan_support <= prof_support[info_profile*64+:64];
    end
    if (fin_state == F_EVAL) begin
      fin_rs <= info_scrub ? info_m != 3'd0 : fin_lost;
    end
  end

  assign idle           = fin_state == F_IDLE;
  assign ver_ready      = fin_state == F_IDLE;
  assign eval_valid     = fin_state == F_EVAL && !eval_plan && !(early && early_skip) || plan_done;
  assign eval_dma       = fin_state == F_EVAL && fin_dma && !early;
  assign eval_unrec     = fin_state == F_EVAL ? fin_unrec && !early : res_unrecoverable && !early;
  assign eval_erase     = fin_erase;
  assign eval_fail      = fin_fail;
  assign eval_surv      = fin_state == F_PLAN ? res_survivors : info_scrub ? fin_mask : 20'd0;
  assign mres_take      = fin_state == F_MRES && mres_valid;
  assign push_valid     = fin_push;
  assign push_rs        = fin_rs;
  assign push_redo      = fin_fail != 20'd0;
  assign push_mask_wait = info_scrub && fin_rs;

  assign plan_valid     = fin_state == F_EVAL && eval_plan;
  assign plan_k         = info_k;
  assign plan_m         = info_m;
  assign plan_l         = info_l;
  assign plan_erased    = fin_erase;
  assign res_ready      = fin_state == F_PLAN;

  assign madm_valid     = fin_state == F_MADM;
  assign madm_job       = info_job;
  assign madm_policy    = info_policy;
  assign madm_len       = info_len;
  assign madm_ctime     = info_ctime;
  assign madm_clen      = info_clen;
  assign madm_tier      = info_tier;
  assign madm_fmt       = info_fmt;
  assign madm_rec       = info_aux;
  assign mres_ready     = fin_state == F_MRES;
  assign early_go       = fin_state == F_PUSH && early;

endmodule
