module en_get_ctl_rec (
    input wire clk,
    input wire rst_n,

    // requests from the host
    input  wire        gadm_valid,
    output wire        gadm_ready,
    input  wire [ 7:0] gadm_op,
    input  wire [63:0] gadm_rec,
    input  wire [ 5:0] gadm_aux,

    // intake into the slot table
    input  wire free_any,
    input  wire free_slot,
    output wire open_valid,
    output wire open_ok,
    output wire open_scrub,
    output wire open_mig,

    // record of the slot
    output reg         slot,
    input  wire [ 3:0] info_job,
    input  wire [ 7:0] info_version,
    input  wire [ 7:0] info_profile,
    input  wire [ 7:0] info_k,
    input  wire [ 7:0] info_m,
    input  wire [ 7:0] info_l,
    input  wire [ 7:0] info_unit,
    input  wire [63:0] info_len,
    input  wire [63:0] info_clen,
    input  wire        info_scrub,
    input  wire        info_dma,
    input  wire [39:0] prof_cfg_k,
    input  wire [23:0] prof_cfg_m,
    input  wire [23:0] prof_cfg_l,
    input  wire [ 7:0] prof_cfg_valid,
    input  wire [15:0] job_err,

    // slot table updates
    output wire       beat_valid,
    output reg  [2:0] beat_index,
    output wire       busy_valid,
    output wire       check_valid,
    output wire       check_dma,
    output wire       check_invalid,

    // hand-off to the verify pass or the verify result stage
    output wire push_valid,
    output wire push_bypass,
    input  wire push_ready,

    // record fetch, read client ID 7
    output wire        rec_cmd_valid,
    input  wire        rec_cmd_ready,
    output wire [63:0] rec_cmd_addr,
    output wire [23:0] rec_cmd_len,
    output wire [ 3:0] rec_cmd_job,
    output wire        rec_cmd_tagged,
    output wire        rec_cmd_eop,
    input  wire        rec_dat_valid,
    output reg         rec_credit
);

  // verilator lint_off UNUSEDPARAM
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [23:0] REC_LEN = EN_REC_BYTES[23:0];

  // record stage states
  localparam [2:0] R_IDLE = 3'd0;
  localparam [2:0] R_CMD = 3'd1;
  localparam [2:0] R_DATA = 3'd2;
  localparam [2:0] R_BUSY = 3'd3;
  localparam [2:0] R_WAIT = 3'd4;
  localparam [2:0] R_CHECK = 3'd5;
  localparam [2:0] R_PUSH = 3'd6;

  reg [2:0] rec_state;
  reg [63:0] rec_addr;

  // intake
  wire adm_get = gadm_op == EN_OP_GET;
  wire adm_scrub = gadm_op == EN_OP_SCRUB;
  wire adm_mig = gadm_op == EN_OP_MIGRATE;
  wire        adm_ok = (adm_get || adm_scrub && gadm_aux[3:0] == 4'd0 ||
                        adm_mig && gadm_aux[5:0] == 6'd0) && gadm_rec[5:0] == 6'd0;
  wire adm_fire = gadm_valid && gadm_ready;
  wire rec_fire = rec_cmd_valid && rec_cmd_ready;

  assign gadm_ready     = rec_state == R_IDLE && free_any;
  assign open_valid     = adm_fire;
  assign open_ok        = adm_ok;
  assign open_scrub     = adm_scrub;
  assign open_mig       = adm_mig;
  assign rec_cmd_valid  = rec_state == R_CMD;
  assign rec_cmd_addr   = rec_addr;
  assign rec_cmd_len    = REC_LEN;
  assign rec_cmd_job    = info_job;
  assign rec_cmd_tagged = 1'b1;
  assign rec_cmd_eop    = 1'b1;

  // record checks
  wire [2:0] rc_prof = info_profile[2:0];
  wire [4:0] rc_cfg_k = prof_cfg_k[rc_prof*EN_K_W+:EN_K_W];
  wire [2:0] rc_cfg_m = prof_cfg_m[rc_prof*EN_M_W+:EN_M_W];
  wire [2:0] rc_cfg_l = prof_cfg_l[rc_prof*EN_M_W+:EN_M_W];
  wire        rc_invalid = info_version != EN_REC_VER_1 ||
                           info_k == 8'd0 || info_k > 8'd16 || info_m > 8'd4 ||
                           info_unit > 8'd2 ||
                           info_len == 64'd0 || info_len[63:32] != 32'd0 ||
                           info_clen == 64'd0 || info_clen[63:32] != 32'd0 ||
                           info_profile > 8'd7 || !prof_cfg_valid[rc_prof] ||
                           {3'd0, rc_cfg_k} != info_k || {5'd0, rc_cfg_m} != info_m ||
                           {5'd0, rc_cfg_l} != info_l;
  wire rc_dma = info_dma || job_err[info_job];

  assign beat_valid    = rec_state == R_DATA && rec_dat_valid;
  assign busy_valid    = rec_state == R_BUSY;
  assign check_valid   = rec_state == R_CHECK;
  assign check_dma     = rc_dma;
  assign check_invalid = rc_invalid;

  // a scrub with parity takes its shard crcs in phase a, so it needs no verify pass. it enters
  // the verify result stage only while the verify pass is idle, so that it never overtakes a
  // job whose verify pass runs
  assign push_valid    = rec_state == R_PUSH;
  assign push_bypass   = info_scrub && info_m != 8'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_state  <= R_IDLE;
      slot       <= 1'b0;
      beat_index <= 3'd0;
    end else begin
      case (rec_state)
        R_IDLE: begin
          if (adm_fire) begin
            slot       <= free_slot;
            beat_index <= 3'd0;
            rec_state  <= adm_ok ? R_CMD : R_IDLE;
          end
        end
        R_CMD: begin
          if (rec_fire) rec_state <= R_DATA;
        end
        R_DATA: begin
          if (rec_dat_valid) begin
            beat_index <= beat_index + 3'd1;
            if (beat_index == 3'd4) rec_state <= R_BUSY;
          end
        end
        // the profile is marked busy two cycles before its configuration is compared, so a
        // coefficient write that races the check is either seen or refused
        R_BUSY:  rec_state <= R_WAIT;
        R_WAIT:  rec_state <= R_CHECK;
        R_CHECK: rec_state <= rc_dma || rc_invalid ? R_IDLE : R_PUSH;
        R_PUSH: begin
          if (push_ready) rec_state <= R_IDLE;
        end
        default: rec_state <= R_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (adm_fire) rec_addr <= gadm_rec;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rec_credit <= 1'b0;
    else rec_credit <= rec_dat_valid;
  end

endmodule
