module en_get_ctl (
    input wire clk,
    input wire rst_n,

    // requests from the host
    input  wire        gadm_valid,
    output wire        gadm_ready,
    input  wire [ 3:0] gadm_job,
    // verilator lint_off UNUSEDSIGNAL
    // completions are matched by job, en_host keeps the queue
    input  wire [ 5:0] gadm_queue,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [ 7:0] gadm_op,
    input  wire [63:0] gadm_rec,
    input  wire [63:0] gadm_sgl,
    input  wire [15:0] gadm_sglcnt,
    input  wire [19:0] gadm_erase,
    input  wire [63:0] gadm_aux,
    input  wire [31:0] gadm_auxlen,

    // completions to the host
    output wire        gcpl_valid,
    input  wire        gcpl_ready,
    output wire [ 3:0] gcpl_job,
    output wire [ 7:0] gcpl_status,
    output wire [ 1:0] gcpl_tier,
    output wire [ 2:0] gcpl_profile,
    output wire [ 1:0] gcpl_unit,
    output wire [ 3:0] gcpl_pool,
    output wire [31:0] gcpl_clen,
    output wire [31:0] gcpl_len,
    output wire [63:0] gcpl_result,
    output wire        gcpl_rel,

    // profiles and roles of en_rs
    output wire [ 7:0] gprof_busy,
    input  wire [39:0] prof_cfg_k,
    input  wire [23:0] prof_cfg_m,
    input  wire [ 7:0] prof_cfg_valid,
    output wire        dec_busy,
    input  wire        enc_borrow,

    // rebuild and check
    output wire         dec_cmd_valid,
    input  wire         dec_cmd_ready,
    output wire         dec_cmd_check,
    output wire [  2:0] dec_cmd_profile,
    output wire [ 15:0] dec_cmd_erase,
    output wire [ 19:0] dec_cmd_surv,
    output wire         dec_dat_valid,
    input  wire         dec_dat_ready,
    output wire [255:0] dec_dat_data,
    output wire [  4:0] dec_dat_col,
    output wire [  8:0] dec_dat_word,
    output wire         dec_dat_last,
    output wire [  9:0] dec_dat_words,
    input  wire         dec_par_valid,
    output wire         dec_par_ready,
    input  wire [255:0] dec_par_data,
    // verilator lint_off UNUSEDSIGNAL
    // rows arrive in erase order and are counted here
    input  wire [  1:0] dec_par_row,
    input  wire         dec_par_last,
    // verilator lint_on UNUSEDSIGNAL
    input  wire         dec_chk_valid,
    output wire         dec_chk_ready,
    input  wire [  3:0] dec_chk_bad,

    // migrate
    output wire         madm_valid,
    input  wire         madm_ready,
    output wire [  3:0] madm_job,
    output wire [  5:0] madm_policy,
    output wire [ 31:0] madm_len,
    output wire [ 63:0] madm_ctime,
    output wire [ 31:0] madm_clen,
    output wire [  1:0] madm_tier,
    output wire [ 63:0] madm_rec,
    input  wire         mres_valid,
    output wire         mres_ready,
    // verilator lint_off UNUSEDSIGNAL
    // one admission is outstanding, so the result is always that job's
    input  wire [  3:0] mres_job,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [  7:0] mres_status,
    input  wire [  1:0] mres_tier,
    input  wire [  2:0] mres_profile,
    input  wire [  1:0] mres_unit,
    input  wire [  3:0] mres_pool,
    input  wire [  4:0] mres_k,
    input  wire [  2:0] mres_m,
    output wire         mobj_valid,
    input  wire         mobj_ready,
    output wire [255:0] mobj_data,
    output wire [  5:0] mobj_bytes,
    output wire         mobj_last,
    output wire [  3:0] mobj_job,
    output wire [ 31:0] mobj_clen,
    output wire         mgo_valid,
    input  wire         mgo_ready,
    output wire [  3:0] mgo_job,
    output wire         mgo_ok,
    input  wire         mdone_valid,
    output wire         mdone_ready,
    input  wire [  3:0] mdone_job,
    input  wire         mdone_ok,
    output wire         mig_busy,

    // record fetch, read client ID 7
    output wire         rec_cmd_valid,
    input  wire         rec_cmd_ready,
    output wire [ 63:0] rec_cmd_addr,
    output wire [ 23:0] rec_cmd_len,
    output wire [  3:0] rec_cmd_job,
    output wire         rec_cmd_tagged,
    output wire         rec_cmd_eop,
    input  wire         rec_dat_valid,
    input  wire [511:0] rec_dat_data,
    // verilator lint_off UNUSEDSIGNAL
    // the record is always five full beats
    input  wire [  6:0] rec_dat_bytes,
    input  wire         rec_dat_eop,
    // verilator lint_on UNUSEDSIGNAL
    input  wire         rec_dat_err,
    output wire         rec_credit,

    // verify pass, read client ID 8
    output wire         ver_cmd_valid,
    input  wire         ver_cmd_ready,
    output wire [ 63:0] ver_cmd_addr,
    output wire [ 23:0] ver_cmd_len,
    output wire [  3:0] ver_cmd_job,
    output wire         ver_cmd_tagged,
    output wire         ver_cmd_eop,
    input  wire         ver_dat_valid,
    input  wire [511:0] ver_dat_data,
    input  wire [  6:0] ver_dat_bytes,
    input  wire         ver_dat_eop,
    input  wire         ver_dat_err,
    output wire         ver_credit,

    // decode phase a, read client ID 9
    output wire         pha_cmd_valid,
    input  wire         pha_cmd_ready,
    output wire [ 63:0] pha_cmd_addr,
    output wire [ 23:0] pha_cmd_len,
    output wire [  3:0] pha_cmd_job,
    output wire         pha_cmd_tagged,
    output wire         pha_cmd_eop,
    input  wire         pha_dat_valid,
    input  wire [511:0] pha_dat_data,
    // verilator lint_off UNUSEDSIGNAL
    // units are whole beats, and a failed job is caught by job_err
    input  wire [  6:0] pha_dat_bytes,
    input  wire         pha_dat_eop,
    input  wire         pha_dat_err,
    // verilator lint_on UNUSEDSIGNAL
    output wire         pha_credit,

    // decode phase b, read client ID 10
    output wire         phb_cmd_valid,
    input  wire         phb_cmd_ready,
    output wire [ 63:0] phb_cmd_addr,
    output wire [ 23:0] phb_cmd_len,
    output wire [  3:0] phb_cmd_job,
    output wire         phb_cmd_tagged,
    output wire         phb_cmd_eop,
    input  wire         phb_dat_valid,
    input  wire [511:0] phb_dat_data,
    // verilator lint_off UNUSEDSIGNAL
    // units are whole beats, and a failed job is caught by job_err
    input  wire [  6:0] phb_dat_bytes,
    input  wire         phb_dat_eop,
    input  wire         phb_dat_err,
    // verilator lint_on UNUSEDSIGNAL
    output wire         phb_credit,

    // scrub report, write client ID 4
    output wire         rpt_cmd_valid,
    input  wire         rpt_cmd_ready,
    output wire [ 63:0] rpt_cmd_addr,
    output wire [ 12:0] rpt_cmd_len,
    output wire [  3:0] rpt_cmd_job,
    output wire         rpt_cmd_tagged,
    output wire         rpt_dat_valid,
    input  wire         rpt_dat_ready,
    output wire [255:0] rpt_dat_data,
    output wire         rpt_dat_last,
    input  wire         rpt_done_valid,
    input  wire         rpt_done_err,

    // jobs and the compressed stream to the output part
    output wire         gjob_valid,
    input  wire         gjob_ready,
    output wire [  3:0] gjob_job,
    output wire [ 63:0] gjob_sgl,
    output wire [ 15:0] gjob_sglcnt,
    output wire [ 31:0] gjob_len,
    output wire [ 31:0] gjob_clen,
    output wire         gstr_valid,
    input  wire         gstr_ready,
    output wire [255:0] gstr_data,
    output wire [  5:0] gstr_bytes,
    output wire         gstr_last,
    input  wire         gend_valid,
    output wire         gend_ready,
    input  wire [  3:0] gend_job,
    input  wire [  7:0] gend_status,

    // job errors of en_dma
    input wire [15:0] job_err
);

  // verilator lint_off UNUSEDPARAM
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer SLOTS = 2;
  localparam integer HDL_N = SLOTS * 32;
  localparam [23:0] REC_LEN = EN_REC_BYTES[23:0];

  // record stage states
  localparam [2:0] R_IDLE = 3'd0;
  localparam [2:0] R_CMD = 3'd1;
  localparam [2:0] R_DATA = 3'd2;
  localparam [2:0] R_BUSY = 3'd3;
  localparam [2:0] R_WAIT = 3'd4;
  localparam [2:0] R_CHECK = 3'd5;
  localparam [2:0] R_PUSH = 3'd6;

  // verify result states
  localparam [2:0] F_IDLE = 3'd0;
  localparam [2:0] F_MASK = 3'd4;
  localparam [2:0] F_EVAL = 3'd1;
  localparam [2:0] F_SURV = 3'd2;
  localparam [2:0] F_PUSH = 3'd3;
  localparam [2:0] F_MADM = 3'd5;
  localparam [2:0] F_MRES = 3'd6;

  integer             i;

  reg     [      2:0] fin_state;

  // slots
  reg     [SLOTS-1:0] slot_used;
  reg     [SLOTS-1:0] slot_busy;
  reg     [SLOTS-1:0] slot_unknown;
  reg     [SLOTS-1:0] slot_ready;
  reg     [SLOTS-1:0] slot_scrub;
  reg     [SLOTS-1:0] slot_invalid;
  reg     [SLOTS-1:0] slot_dma;
  reg     [SLOTS-1:0] slot_unrec;
  reg     [SLOTS-1:0] slot_corrupt;
  reg     [SLOTS-1:0] slot_rs;
  reg     [SLOTS-1:0] slot_decoded;
  reg     [SLOTS-1:0] slot_gend;
  reg     [SLOTS-1:0] slot_bdone;
  reg     [SLOTS-1:0] slot_mask_wait;
  reg     [SLOTS-1:0] slot_rec_ok;
  reg     [SLOTS-1:0] slot_mig;
  reg     [SLOTS-1:0] slot_rel;
  reg     [SLOTS-1:0] slot_refused;
  reg     [SLOTS-1:0] slot_mgo;
  reg     [SLOTS-1:0] slot_mdone;
  reg     [SLOTS-1:0] slot_mdone_ok;
  reg     [      7:0] slot_policy    [0:SLOTS-1];
  reg     [     63:0] slot_ctime     [0:SLOTS-1];
  reg     [      7:0] slot_mstatus   [0:SLOTS-1];
  reg     [      1:0] slot_ntier     [0:SLOTS-1];
  reg     [      2:0] slot_nprofile  [0:SLOTS-1];
  reg     [      1:0] slot_nunit     [0:SLOTS-1];
  reg     [      3:0] slot_npool     [0:SLOTS-1];
  reg     [      4:0] slot_nk        [0:SLOTS-1];
  reg     [      2:0] slot_nm        [0:SLOTS-1];
  reg     [      3:0] slot_job       [0:SLOTS-1];
  reg     [     63:0] slot_sgl       [0:SLOTS-1];
  reg     [     15:0] slot_sglcnt    [0:SLOTS-1];
  reg     [     19:0] slot_named     [0:SLOTS-1];
  reg     [     63:0] slot_aux       [0:SLOTS-1];
  reg     [     31:0] slot_auxlen    [0:SLOTS-1];
  reg     [      7:0] slot_version   [0:SLOTS-1];
  reg     [      7:0] slot_profile   [0:SLOTS-1];
  reg     [      7:0] slot_k         [0:SLOTS-1];
  reg     [      7:0] slot_m         [0:SLOTS-1];
  reg     [      7:0] slot_tier      [0:SLOTS-1];
  reg     [      7:0] slot_pool      [0:SLOTS-1];
  reg     [      7:0] slot_unit      [0:SLOTS-1];
  reg     [     63:0] slot_len       [0:SLOTS-1];
  reg     [     63:0] slot_clen      [0:SLOTS-1];
  reg     [     19:0] slot_erase     [0:SLOTS-1];
  reg     [     19:0] slot_surv      [0:SLOTS-1];
  reg     [     19:0] slot_fail      [0:SLOTS-1];
  reg     [     31:0] slot_count     [0:SLOTS-1];
  reg     [     63:0] slot_handle    [0:HDL_N-1];
  reg     [     31:0] slot_crc       [0:HDL_N-1];

  // handle and crc tables are indexed by {slot, shard}, so a lookup is a plain multiplexer
  function [5:0] shard_index;
    input slot_sel;
    input [4:0] shard;
    begin
      shard_index = {slot_sel, shard};
    end
  endfunction

  // verify, migrate and completion handshakes used ahead of their logic
  wire ver_done_valid;
  wire mig_any;
  reg cpl_valid;
  reg cpl_mig;
  reg mgo_valid_r;
  reg [3:0] mgo_job_r;
  reg mgo_ok_r;
  wire mgo_slot = !slot_mgo[0];
  wire mgo_load = slot_mgo != {SLOTS{1'b0}} && (!mgo_valid_r || mgo_ready);
  wire mdone_slot = !(slot_used[0] && slot_rel[0] && slot_job[0] == mdone_job);

  // free slot, lowest first
  wire slot_free = !slot_used[0] || !slot_used[1];
  wire free_slot = slot_used[0];

  // record stage
  reg [2:0] rec_state;
  reg rec_slot;
  reg [2:0] rec_beat;
  reg [63:0] rec_addr;

  wire adm_get = gadm_op == EN_OP_GET;
  wire adm_scrub = gadm_op == EN_OP_SCRUB;
  wire adm_mig = gadm_op == EN_OP_MIGRATE;
  wire        adm_ok = (adm_get || adm_scrub && gadm_aux[3:0] == 4'd0 ||
                        adm_mig && gadm_aux[5:0] == 6'd0) && gadm_rec[5:0] == 6'd0;
  wire adm_fire = gadm_valid && gadm_ready;
  wire ver_start_ready;
  wire rec_fire = rec_cmd_valid && rec_cmd_ready;

  assign gadm_ready     = rec_state == R_IDLE && slot_free;
  assign rec_cmd_valid  = rec_state == R_CMD;
  assign rec_cmd_addr   = rec_addr;
  assign rec_cmd_len    = REC_LEN;
  assign rec_cmd_job    = slot_job[rec_slot];
  assign rec_cmd_tagged = 1'b1;
  assign rec_cmd_eop    = 1'b1;

  // record checks
  wire [7:0] rc_profile = slot_profile[rec_slot];
  wire [7:0] rc_k = slot_k[rec_slot];
  wire [7:0] rc_m = slot_m[rec_slot];
  wire [2:0] rc_prof = rc_profile[2:0];
  wire [4:0] rc_cfg_k = prof_cfg_k[rc_prof*EN_K_W+:EN_K_W];
  wire [2:0] rc_cfg_m = prof_cfg_m[rc_prof*EN_M_W+:EN_M_W];
  wire        rc_invalid = slot_version[rec_slot] != EN_REC_VER_1 ||
                           rc_k == 8'd0 || rc_k > 8'd16 || rc_m > 8'd4 ||
                           slot_unit[rec_slot] > 8'd2 ||
                           slot_len[rec_slot] == 64'd0 || slot_len[rec_slot][63:32] != 32'd0 ||
                           slot_clen[rec_slot] == 64'd0 || slot_clen[rec_slot][63:32] != 32'd0 ||
                           rc_profile > 8'd7 || !prof_cfg_valid[rc_prof] ||
                           {3'd0, rc_cfg_k} != rc_k || {5'd0, rc_cfg_m} != rc_m;
  wire rc_dma = slot_dma[rec_slot] || job_err[slot_job[rec_slot]];

  // a scrub with parity takes its shard crcs in phase a, so it needs no verify pass. it enters
  // the verify result stage only while the verify pass is idle, because that stage takes the
  // verify result as a pulse
  wire rec_bypass = slot_scrub[rec_slot] && slot_m[rec_slot] != 8'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_state <= R_IDLE;
      rec_slot  <= 1'b0;
      rec_beat  <= 3'd0;
    end else begin
      case (rec_state)
        R_IDLE: begin
          if (adm_fire) begin
            rec_slot  <= free_slot;
            rec_beat  <= 3'd0;
            rec_state <= adm_ok ? R_CMD : R_IDLE;
          end
        end
        R_CMD: begin
          if (rec_fire) rec_state <= R_DATA;
        end
        R_DATA: begin
          if (rec_dat_valid) begin
            rec_beat <= rec_beat + 3'd1;
            if (rec_beat == 3'd4) rec_state <= R_BUSY;
          end
        end
        // the profile is marked busy two cycles before its configuration is compared, so a
        // coefficient write that races the check is either seen or refused
        R_BUSY:  rec_state <= R_WAIT;
        R_WAIT:  rec_state <= R_CHECK;
        R_CHECK: rec_state <= rc_dma || rc_invalid ? R_IDLE : R_PUSH;
        R_PUSH: begin
          if (fin_state == F_IDLE && ver_start_ready && !(rec_bypass && ver_done_valid)) begin
            rec_state <= R_IDLE;
          end
        end
        default: rec_state <= R_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (adm_fire) rec_addr <= gadm_rec;
  end

  reg rec_credit_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rec_credit_r <= 1'b0;
    else rec_credit_r <= rec_dat_valid;
  end

  assign rec_credit = rec_credit_r;

  // shard crcs of check jobs
  wire        pha_crc_slot;
  wire [ 4:0] pha_crc_shard;
  wire        pha_mask_valid;
  wire        pha_mask_slot;
  wire [19:0] pha_mask_fail;

  // verify result
  wire [19:0] ver_done_fail;
  wire        ver_done_err;
  wire        ver_slot;
  reg         fin_slot;
  reg  [19:0] fin_fail;
  reg         fin_err;
  reg  [ 4:0] fin_index;
  reg  [ 4:0] fin_taken;
  reg  [19:0] fin_surv;
  reg  [19:0] fin_mask;
  reg  [19:0] fin_erase;
  reg  [19:0] fin_data;
  reg  [19:0] mask_next;
  reg         fin_rs;
  reg  [ 4:0] fin_count;
  wire [31:0] mask_all = {12'd0, fin_mask};
  wire [31:0] erase_all = {12'd0, fin_erase};
  wire [ 4:0] fin_k = slot_k[fin_slot][4:0];
  wire [ 2:0] fin_m = slot_m[fin_slot][2:0];
  wire        fin_scrub = slot_scrub[fin_slot];
  wire        pha_q_ready;
  wire        phb_q_ready;
  wire        fin_push = fin_state == F_PUSH && phb_q_ready && (!fin_rs || pha_q_ready);

  always @(*) begin
    for (i = 0; i < EN_SHARDS; i = i + 1) begin
      mask_next[i] = i < {27'd0, fin_k + {2'd0, fin_m}};
    end
    fin_count = 5'd0;
    for (i = 0; i < EN_SHARDS; i = i + 1) begin
      fin_count = fin_count + {4'd0, fin_erase[i]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_state <= F_IDLE;
      fin_slot  <= 1'b0;
    end else begin
      case (fin_state)
        F_IDLE: begin
          if (ver_done_valid) begin
            fin_slot  <= ver_slot;
            fin_state <= F_MASK;
          end else if (rec_state == R_PUSH && rec_bypass && ver_start_ready) begin
            fin_slot  <= rec_slot;
            fin_state <= F_MASK;
          end
        end
        F_MASK:  fin_state <= F_EVAL;
        F_EVAL: begin
          if (fin_err || job_err[slot_job[fin_slot]] || !fin_scrub && fin_count > {2'd0, fin_m}) begin
            fin_state <= F_IDLE;
          end else begin
            fin_state <= fin_scrub ? F_PUSH : slot_mig[fin_slot] ? F_MADM : F_SURV;
          end
        end
        F_MADM: begin
          if (madm_ready) fin_state <= F_MRES;
        end
        F_MRES: begin
          if (mres_valid) fin_state <= mres_status == EN_ST_OK ? F_SURV : F_IDLE;
        end
        F_SURV: begin
          if (fin_index == 5'd19) fin_state <= F_PUSH;
        end
        F_PUSH: begin
          if (fin_push) fin_state <= F_IDLE;
        end
        default: fin_state <= F_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (fin_state == F_IDLE) begin
      fin_fail <= ver_done_valid ? ver_done_fail : 20'd0;
      fin_err  <= ver_done_valid && ver_done_err;
    end
    if (fin_state == F_MASK) begin
      fin_mask  <= mask_next;
      fin_erase <= fin_scrub ? 20'd0 : (slot_named[fin_slot] & mask_next) | fin_fail;
      fin_data  <= ~(20'hFFFFF << fin_k);
    end
    if (fin_state == F_EVAL) begin
      fin_index <= 5'd0;
      fin_taken <= 5'd0;
      fin_surv  <= fin_scrub ? fin_mask : 20'd0;
      fin_rs    <= fin_scrub ? fin_m != 3'd0 : (fin_erase & fin_data) != 20'd0;
    end
    if (fin_state == F_SURV) begin
      fin_index <= fin_index + 5'd1;
      if (mask_all[fin_index] && !erase_all[fin_index] && fin_taken != fin_k) begin
        fin_surv[fin_index] <= 1'b1;
        fin_taken <= fin_taken + 5'd1;
      end
    end
  end

  // decode queues
  wire pha_q_valid;
  wire pha_q_slot;
  wire phb_q_valid;
  wire phb_q_slot;
  wire pha_start_ready;
  wire phb_start_ready;
  wire [1:0] pha_q_count_unused;
  wire [1:0] phb_q_count_unused;

  en_fifo #(
      .WIDTH(1),
      .DEPTH(2)
  ) u_pha_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fin_push && fin_rs),
      .in_ready (pha_q_ready),
      .in_data  (fin_slot),
      .out_valid(pha_q_valid),
      .out_ready(pha_start_ready),
      .out_data (pha_q_slot),
      .count    (pha_q_count_unused)
  );

  en_fifo #(
      .WIDTH(1),
      .DEPTH(2)
  ) u_phb_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fin_push),
      .in_ready (phb_q_ready),
      .in_data  (fin_slot),
      .out_valid(phb_q_valid),
      .out_ready(phb_start_ready),
      .out_data (phb_q_slot),
      .count    (phb_q_count_unused)
  );

  // decoder role in progress
  wire        pha_rs_start;
  wire        phb_done_valid;
  wire        phb_done_corrupt;
  wire        phb_done_err;
  wire [31:0] phb_done_count;
  wire        phb_slot;
  wire        pha_slot;
  reg  [ 1:0] rs_jobs;
  reg         dec_busy_r;
  wire        rs_end = phb_done_valid && slot_rs[phb_slot];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_jobs    <= 2'd0;
      dec_busy_r <= 1'b0;
    end else begin
      if (pha_rs_start != rs_end) rs_jobs <= pha_rs_start ? rs_jobs + 2'd1 : rs_jobs - 2'd1;
      dec_busy_r <= rs_jobs != 2'd0 || pha_rs_start || mig_any;
    end
  end

  assign dec_busy = dec_busy_r;

  // completion
  reg [3:0] cpl_job;
  reg [7:0] cpl_status;
  reg [1:0] cpl_tier;
  reg [2:0] cpl_profile;
  reg [1:0] cpl_unit;
  reg [3:0] cpl_pool;
  reg [31:0] cpl_clen;
  reg [31:0] cpl_len;
  reg [63:0] cpl_result;
  reg cpl_rel;

  wire [SLOTS-1:0] slot_done = slot_used & (slot_ready | slot_decoded & slot_bdone &
      (slot_scrub & ~slot_mask_wait | slot_mig & slot_mdone | ~slot_scrub & ~slot_mig & slot_gend));
  wire cpl_load = slot_done != {SLOTS{1'b0}} && (!cpl_valid || gcpl_ready);
  wire cpl_slot = !slot_done[0];
  wire cs_dma = slot_dma[cpl_slot] || job_err[slot_job[cpl_slot]];
  wire cs_fields = slot_rec_ok[cpl_slot];
  wire [31:0] cs_count = slot_count[cpl_slot];
  wire [15:0] cs_count16 = cs_count[31:16] != 16'd0 ? 16'hFFFF : cs_count[15:0];
  wire cs_over = cs_count > slot_auxlen[cpl_slot];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cpl_valid <= 1'b0;
    else if (cpl_load) cpl_valid <= 1'b1;
    else if (gcpl_ready) cpl_valid <= 1'b0;
  end

  always @(posedge clk) begin
    if (cpl_load) begin
      cpl_job <= slot_job[cpl_slot];
      cpl_rel <= slot_rel[cpl_slot];
      cpl_mig <= slot_mig[cpl_slot];
      if (slot_invalid[cpl_slot]) cpl_status <= EN_ST_INVALID;
      else if (slot_refused[cpl_slot]) cpl_status <= slot_mstatus[cpl_slot];
      else if (slot_rel[cpl_slot] && slot_mdone_ok[cpl_slot]) cpl_status <= EN_ST_OK;
      else if (cs_dma) cpl_status <= EN_ST_DMA_ERROR;
      else if (slot_rel[cpl_slot]) cpl_status <= EN_ST_DATA_CORRUPT;
      else if (slot_unrec[cpl_slot]) cpl_status <= EN_ST_UNRECOVERABLE;
      else if (slot_corrupt[cpl_slot]) cpl_status <= EN_ST_DATA_CORRUPT;
      else cpl_status <= EN_ST_OK;
      cpl_tier    <= cs_fields ? slot_tier[cpl_slot][1:0] : 2'd0;
      cpl_profile <= cs_fields ? slot_profile[cpl_slot][2:0] : 3'd0;
      cpl_unit    <= cs_fields ? slot_unit[cpl_slot][1:0] : 2'd0;
      cpl_pool    <= cs_fields ? slot_pool[cpl_slot][3:0] : 4'd0;
      cpl_clen    <= cs_fields ? slot_clen[cpl_slot][31:0] : 32'd0;
      cpl_len     <= cs_fields ? slot_len[cpl_slot][31:0] : 32'd0;
      if (slot_rel[cpl_slot]) begin
        cpl_tier    <= slot_ntier[cpl_slot];
        cpl_profile <= slot_nprofile[cpl_slot];
        cpl_unit    <= slot_nunit[cpl_slot];
        cpl_pool    <= slot_npool[cpl_slot];
      end
      if (slot_refused[cpl_slot] && slot_mstatus[cpl_slot] != EN_ST_UNCHANGED) begin
        cpl_tier    <= 2'd0;
        cpl_profile <= 3'd0;
        cpl_unit    <= 2'd0;
        cpl_pool    <= 4'd0;
        cpl_clen    <= 32'd0;
        cpl_len     <= 32'd0;
      end
      if (!cs_fields || slot_refused[cpl_slot]) cpl_result <= 64'd0;
      else if (slot_rel[cpl_slot]) begin
        cpl_result <= {
          12'd0, slot_erase[cpl_slot], 16'd0, 5'd0, slot_nm[cpl_slot], 3'd0, slot_nk[cpl_slot]
        };
      end else if (slot_scrub[cpl_slot]) begin
        cpl_result <= {12'd0, slot_fail[cpl_slot], 15'd0, cs_over, cs_count16};
      end else begin
        cpl_result <= {44'd0, slot_erase[cpl_slot]};
      end
    end
  end

  assign gcpl_valid   = cpl_valid;
  assign gcpl_job     = cpl_job;
  assign gcpl_status  = cpl_status;
  assign gcpl_tier    = cpl_tier;
  assign gcpl_profile = cpl_profile;
  assign gcpl_unit    = cpl_unit;
  assign gcpl_pool    = cpl_pool;
  assign gcpl_clen    = cpl_clen;
  assign gcpl_len     = cpl_len;
  assign gcpl_result  = cpl_result;
  assign gcpl_rel     = cpl_rel;

  // a migrate holds both roles of en_rs from intake until its completion is taken
  assign mig_any      = (slot_used & slot_mig) != {SLOTS{1'b0}} || cpl_valid && cpl_mig;

  assign mig_busy     = mig_any;

  // profiles in use
  reg [7:0] prof_busy;

  // until its record names the profile, a job counts as using every profile, so no coefficient
  // write can slip in between the intake and the record check
  always @(*) begin
    prof_busy = slot_unknown != {SLOTS{1'b0}} ? 8'hFF : 8'd0;
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (slot_busy[i]) prof_busy[slot_profile[i][2:0]] = 1'b1;
    end
  end

  assign gprof_busy = prof_busy;

  // slot updates
  wire gend_slot = !(slot_used[0] && slot_job[0] == gend_job && slot_decoded[0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_used      <= {SLOTS{1'b0}};
      slot_busy      <= {SLOTS{1'b0}};
      slot_unknown   <= {SLOTS{1'b0}};
      slot_ready     <= {SLOTS{1'b0}};
      slot_scrub     <= {SLOTS{1'b0}};
      slot_invalid   <= {SLOTS{1'b0}};
      slot_dma       <= {SLOTS{1'b0}};
      slot_unrec     <= {SLOTS{1'b0}};
      slot_corrupt   <= {SLOTS{1'b0}};
      slot_rs        <= {SLOTS{1'b0}};
      slot_decoded   <= {SLOTS{1'b0}};
      slot_gend      <= {SLOTS{1'b0}};
      slot_bdone     <= {SLOTS{1'b0}};
      slot_mask_wait <= {SLOTS{1'b0}};
      slot_mig       <= {SLOTS{1'b0}};
      slot_rel       <= {SLOTS{1'b0}};
      slot_refused   <= {SLOTS{1'b0}};
      slot_mgo       <= {SLOTS{1'b0}};
      slot_mdone     <= {SLOTS{1'b0}};
      slot_mdone_ok  <= {SLOTS{1'b0}};
      slot_rec_ok    <= {SLOTS{1'b0}};
    end else begin
      if (cpl_load) begin
        slot_used[cpl_slot]  <= 1'b0;
        slot_busy[cpl_slot]  <= 1'b0;
        slot_ready[cpl_slot] <= 1'b0;
      end
      if (adm_fire) begin
        slot_used[free_slot]      <= 1'b1;
        slot_busy[free_slot]      <= 1'b0;
        slot_unknown[free_slot]   <= adm_ok;
        slot_ready[free_slot]     <= !adm_ok;
        slot_scrub[free_slot]     <= adm_scrub;
        slot_invalid[free_slot]   <= !adm_ok;
        slot_dma[free_slot]       <= 1'b0;
        slot_unrec[free_slot]     <= 1'b0;
        slot_corrupt[free_slot]   <= 1'b0;
        slot_rs[free_slot]        <= 1'b0;
        slot_decoded[free_slot]   <= 1'b0;
        slot_gend[free_slot]      <= 1'b0;
        slot_bdone[free_slot]     <= 1'b0;
        slot_mask_wait[free_slot] <= 1'b0;
        slot_mig[free_slot]       <= adm_mig;
        slot_rel[free_slot]       <= 1'b0;
        slot_refused[free_slot]   <= 1'b0;
        slot_mgo[free_slot]       <= 1'b0;
        slot_mdone[free_slot]     <= 1'b0;
        slot_mdone_ok[free_slot]  <= 1'b0;
        slot_rec_ok[free_slot]    <= 1'b0;
      end
      if (rec_state == R_DATA && rec_dat_valid && rec_dat_err) slot_dma[rec_slot] <= 1'b1;
      if (rec_state == R_BUSY) begin
        slot_busy[rec_slot]    <= rc_profile < 8'd8;
        slot_unknown[rec_slot] <= 1'b0;
      end
      if (rec_state == R_CHECK) begin
        if (rc_dma) begin
          slot_dma[rec_slot]   <= 1'b1;
          slot_ready[rec_slot] <= 1'b1;
        end else if (rc_invalid) begin
          slot_invalid[rec_slot] <= 1'b1;
          slot_ready[rec_slot]   <= 1'b1;
        end else begin
          slot_rec_ok[rec_slot] <= 1'b1;
        end
      end
      if (fin_state == F_EVAL) begin
        if (fin_err || job_err[slot_job[fin_slot]]) begin
          slot_dma[fin_slot]   <= 1'b1;
          slot_ready[fin_slot] <= 1'b1;
        end else if (!fin_scrub && fin_count > {2'd0, fin_m}) begin
          slot_unrec[fin_slot] <= 1'b1;
          slot_ready[fin_slot] <= 1'b1;
        end
      end
      if (pha_mask_valid) slot_mask_wait[pha_mask_slot] <= 1'b0;
      if (fin_push) begin
        slot_mask_wait[fin_slot] <= fin_scrub && fin_rs;
        slot_decoded[fin_slot]   <= 1'b1;
        slot_rs[fin_slot]        <= fin_rs;
      end
      if (fin_state == F_MRES && mres_valid) begin
        if (mres_status == EN_ST_OK) begin
          slot_rel[fin_slot] <= 1'b1;
        end else begin
          slot_refused[fin_slot] <= 1'b1;
          slot_ready[fin_slot]   <= 1'b1;
        end
      end
      if (mgo_load) slot_mgo[mgo_slot] <= 1'b0;
      if (mdone_valid) begin
        slot_mdone[mdone_slot]    <= 1'b1;
        slot_mdone_ok[mdone_slot] <= mdone_ok;
      end
      if (phb_done_valid) begin
        slot_mgo[phb_slot]   <= slot_mig[phb_slot];
        slot_bdone[phb_slot] <= 1'b1;
        if (phb_done_corrupt) slot_corrupt[phb_slot] <= 1'b1;
        if (phb_done_err) slot_dma[phb_slot] <= 1'b1;
      end
      if (gend_valid) begin
        slot_gend[gend_slot] <= 1'b1;
        if (gend_status == EN_ST_DMA_ERROR) slot_dma[gend_slot] <= 1'b1;
        if (gend_status == EN_ST_DATA_CORRUPT) slot_corrupt[gend_slot] <= 1'b1;
      end
    end
  end

  assign gend_ready = 1'b1;

  // slot fields
  always @(posedge clk) begin
    if (adm_fire) begin
      slot_job[free_slot]     <= gadm_job;
      slot_sgl[free_slot]     <= gadm_sgl;
      slot_sglcnt[free_slot]  <= gadm_sglcnt;
      slot_named[free_slot]   <= gadm_erase;
      slot_aux[free_slot]     <= gadm_aux;
      slot_auxlen[free_slot]  <= gadm_auxlen;
      slot_version[free_slot] <= 8'd0;
      slot_erase[free_slot]   <= 20'd0;
      slot_fail[free_slot]    <= 20'd0;
      slot_count[free_slot]   <= 32'd0;
    end
    if (rec_state == R_DATA && rec_dat_valid) begin
      case (rec_beat)
        3'd0: begin
          slot_version[rec_slot] <= rec_dat_data[EN_REC_VERSION+:8];
          slot_profile[rec_slot] <= rec_dat_data[EN_REC_PROFILE+:8];
          slot_policy[rec_slot]  <= rec_dat_data[EN_REC_POLICY+:8];
          slot_ctime[rec_slot]   <= rec_dat_data[EN_REC_CTIME+:64];
          slot_k[rec_slot]       <= rec_dat_data[EN_REC_K+:8];
          slot_m[rec_slot]       <= rec_dat_data[EN_REC_M+:8];
          slot_tier[rec_slot]    <= rec_dat_data[EN_REC_TIER+:8];
          slot_pool[rec_slot]    <= rec_dat_data[EN_REC_POOL+:8];
          slot_unit[rec_slot]    <= rec_dat_data[EN_REC_UNIT+:8];
          slot_len[rec_slot]     <= rec_dat_data[EN_REC_LEN+:64];
          slot_clen[rec_slot]    <= rec_dat_data[EN_REC_CLEN+:64];
        end
        3'd1: begin
          for (i = 0; i < 8; i = i + 1) begin
            slot_handle[shard_index(rec_slot, i[4:0])] <= rec_dat_data[i*64+:64];
          end
        end
        3'd2: begin
          for (i = 0; i < 8; i = i + 1) begin
            slot_handle[shard_index(rec_slot, 5'd8+i[4:0])] <= rec_dat_data[i*64+:64];
          end
        end
        3'd3: begin
          for (i = 0; i < 4; i = i + 1) begin
            slot_handle[shard_index(rec_slot, 5'd16+i[4:0])] <= rec_dat_data[i*64+:64];
          end
          for (i = 0; i < 8; i = i + 1) begin
            slot_crc[shard_index(rec_slot, i[4:0])] <= rec_dat_data[256+i*32+:32];
          end
        end
        default: begin
          for (i = 0; i < 12; i = i + 1) begin
            slot_crc[shard_index(rec_slot, 5'd8+i[4:0])] <= rec_dat_data[i*32+:32];
          end
        end
      endcase
    end
    if (fin_state == F_EVAL) begin
      slot_erase[fin_slot] <= fin_erase;
      slot_fail[fin_slot]  <= fin_fail;
      slot_surv[fin_slot]  <= fin_scrub ? fin_mask : 20'd0;
    end
    if (fin_state == F_PUSH && !fin_scrub) slot_surv[fin_slot] <= fin_surv;
    if (phb_done_valid) slot_count[phb_slot] <= phb_done_count;
    if (pha_mask_valid) slot_fail[pha_mask_slot] <= pha_mask_fail;
    if (fin_state == F_MRES && mres_valid) begin
      slot_mstatus[fin_slot]  <= mres_status;
      slot_ntier[fin_slot]    <= mres_tier;
      slot_nprofile[fin_slot] <= mres_profile;
      slot_nunit[fin_slot]    <= mres_unit;
      slot_npool[fin_slot]    <= mres_pool;
      slot_nk[fin_slot]       <= mres_k;
      slot_nm[fin_slot]       <= mres_m;
    end
  end

  // verify pass
  wire [4:0] ver_hdl_shard;
  wire [4:0] ver_chk_shard;

  en_get_ctl_ver u_ver (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (rec_state == R_PUSH && !rec_bypass && fin_state == F_IDLE),
      .start_ready   (ver_start_ready),
      .start_slot    (rec_slot),
      .slot          (ver_slot),
      .info_job      (slot_job[ver_slot]),
      .info_k        (slot_k[ver_slot][4:0]),
      .info_m        (slot_m[ver_slot][2:0]),
      .info_unit     (slot_unit[ver_slot][1:0]),
      .info_clen     (slot_clen[ver_slot][31:0]),
      .info_skip     (slot_scrub[ver_slot] ? 20'd0 : slot_named[ver_slot]),
      .hdl_shard     (ver_hdl_shard),
      .hdl_addr      (slot_handle[shard_index(ver_slot, ver_hdl_shard)]),
      .hdl_crc       (slot_crc[shard_index(ver_slot, ver_hdl_shard)]),
      .chk_shard     (ver_chk_shard),
      .chk_crc       (slot_crc[shard_index(ver_slot, ver_chk_shard)]),
      .ver_cmd_valid (ver_cmd_valid),
      .ver_cmd_ready (ver_cmd_ready),
      .ver_cmd_addr  (ver_cmd_addr),
      .ver_cmd_len   (ver_cmd_len),
      .ver_cmd_job   (ver_cmd_job),
      .ver_cmd_tagged(ver_cmd_tagged),
      .ver_cmd_eop   (ver_cmd_eop),
      .ver_dat_valid (ver_dat_valid),
      .ver_dat_data  (ver_dat_data),
      .ver_dat_bytes (ver_dat_bytes),
      .ver_dat_eop   (ver_dat_eop),
      .ver_dat_err   (ver_dat_err),
      .ver_credit    (ver_credit),
      .done_valid    (ver_done_valid),
      .done_fail     (ver_done_fail),
      .done_err      (ver_done_err)
  );

  // decode phase a
  wire [4:0] pha_hdl_shard;

  en_get_ctl_pha u_pha (
      .clk            (clk),
      .rst_n          (rst_n),
      .start_valid    (pha_q_valid),
      .start_ready    (pha_start_ready),
      .start_slot     (pha_q_slot),
      .slot           (pha_slot),
      .info_job       (slot_job[pha_slot]),
      .info_k         (slot_k[pha_slot][4:0]),
      .info_m         (slot_m[pha_slot][2:0]),
      .info_unit      (slot_unit[pha_slot][1:0]),
      .info_profile   (slot_profile[pha_slot][2:0]),
      .info_clen      (slot_clen[pha_slot][31:0]),
      .info_check     (slot_scrub[pha_slot]),
      .info_erase     (slot_erase[pha_slot][15:0]),
      .info_surv      (slot_surv[pha_slot]),
      .rs_start       (pha_rs_start),
      .dec_busy       (dec_busy_r),
      .enc_borrow     (enc_borrow),
      .hdl_shard      (pha_hdl_shard),
      .hdl_addr       (slot_handle[shard_index(pha_slot, pha_hdl_shard)]),
      .crc_slot       (pha_crc_slot),
      .crc_shard      (pha_crc_shard),
      .crc_value      (slot_crc[shard_index(pha_crc_slot, pha_crc_shard)]),
      .mask_valid     (pha_mask_valid),
      .mask_slot      (pha_mask_slot),
      .mask_fail      (pha_mask_fail),
      .pha_cmd_valid  (pha_cmd_valid),
      .pha_cmd_ready  (pha_cmd_ready),
      .pha_cmd_addr   (pha_cmd_addr),
      .pha_cmd_len    (pha_cmd_len),
      .pha_cmd_job    (pha_cmd_job),
      .pha_cmd_tagged (pha_cmd_tagged),
      .pha_cmd_eop    (pha_cmd_eop),
      .pha_dat_valid  (pha_dat_valid),
      .pha_dat_data   (pha_dat_data),
      .pha_credit     (pha_credit),
      .dec_cmd_valid  (dec_cmd_valid),
      .dec_cmd_ready  (dec_cmd_ready),
      .dec_cmd_check  (dec_cmd_check),
      .dec_cmd_profile(dec_cmd_profile),
      .dec_cmd_erase  (dec_cmd_erase),
      .dec_cmd_surv   (dec_cmd_surv),
      .dec_dat_valid  (dec_dat_valid),
      .dec_dat_ready  (dec_dat_ready),
      .dec_dat_data   (dec_dat_data),
      .dec_dat_col    (dec_dat_col),
      .dec_dat_word   (dec_dat_word),
      .dec_dat_last   (dec_dat_last),
      .dec_dat_words  (dec_dat_words)
  );

  // decode phase b
  wire [4:0] phb_hdl_shard;
  wire [4:0] phb_crc_shard;

  en_get_ctl_phb u_phb (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (phb_q_valid),
      .start_ready   (phb_start_ready),
      .start_slot    (phb_q_slot),
      .slot          (phb_slot),
      .info_job      (slot_job[phb_slot]),
      .info_k        (slot_k[phb_slot][4:0]),
      .info_m        (slot_m[phb_slot][2:0]),
      .info_unit     (slot_unit[phb_slot][1:0]),
      .info_clen     (slot_clen[phb_slot][31:0]),
      .info_len      (slot_len[phb_slot][31:0]),
      .info_sgl      (slot_sgl[phb_slot]),
      .info_sglcnt   (slot_sglcnt[phb_slot]),
      .info_check    (slot_scrub[phb_slot]),
      .info_mig      (slot_mig[phb_slot]),
      .info_erase    (slot_erase[phb_slot]),
      .info_aux      (slot_aux[phb_slot]),
      .info_auxlen   (slot_auxlen[phb_slot]),
      .hdl_shard     (phb_hdl_shard),
      .hdl_addr      (slot_handle[shard_index(phb_slot, phb_hdl_shard)]),
      .crc_shard     (phb_crc_shard),
      .crc_value     (slot_crc[shard_index(phb_slot, phb_crc_shard)]),
      .phb_cmd_valid (phb_cmd_valid),
      .phb_cmd_ready (phb_cmd_ready),
      .phb_cmd_addr  (phb_cmd_addr),
      .phb_cmd_len   (phb_cmd_len),
      .phb_cmd_job   (phb_cmd_job),
      .phb_cmd_tagged(phb_cmd_tagged),
      .phb_cmd_eop   (phb_cmd_eop),
      .phb_dat_valid (phb_dat_valid),
      .phb_dat_data  (phb_dat_data),
      .phb_credit    (phb_credit),
      .dec_par_valid (dec_par_valid),
      .dec_par_ready (dec_par_ready),
      .dec_par_data  (dec_par_data),
      .dec_chk_valid (dec_chk_valid),
      .dec_chk_ready (dec_chk_ready),
      .dec_chk_bad   (dec_chk_bad),
      .gjob_valid    (gjob_valid),
      .gjob_ready    (gjob_ready),
      .gjob_job      (gjob_job),
      .gjob_sgl      (gjob_sgl),
      .gjob_sglcnt   (gjob_sglcnt),
      .gjob_len      (gjob_len),
      .gjob_clen     (gjob_clen),
      .gstr_valid    (gstr_valid),
      .gstr_ready    (gstr_ready),
      .gstr_data     (gstr_data),
      .gstr_bytes    (gstr_bytes),
      .gstr_last     (gstr_last),
      .mobj_valid    (mobj_valid),
      .mobj_ready    (mobj_ready),
      .mobj_data     (mobj_data),
      .mobj_bytes    (mobj_bytes),
      .mobj_last     (mobj_last),
      .mobj_job      (mobj_job),
      .mobj_clen     (mobj_clen),
      .rpt_cmd_valid (rpt_cmd_valid),
      .rpt_cmd_ready (rpt_cmd_ready),
      .rpt_cmd_addr  (rpt_cmd_addr),
      .rpt_cmd_len   (rpt_cmd_len),
      .rpt_cmd_job   (rpt_cmd_job),
      .rpt_cmd_tagged(rpt_cmd_tagged),
      .rpt_dat_valid (rpt_dat_valid),
      .rpt_dat_ready (rpt_dat_ready),
      .rpt_dat_data  (rpt_dat_data),
      .rpt_dat_last  (rpt_dat_last),
      .rpt_done_valid(rpt_done_valid),
      .rpt_done_err  (rpt_done_err),
      .done_valid    (phb_done_valid),
      .done_corrupt  (phb_done_corrupt),
      .done_err      (phb_done_err),
      .done_count    (phb_done_count)
  );

  // migrate admission to en_tier
  assign madm_valid  = fin_state == F_MADM;
  assign madm_job    = slot_job[fin_slot];
  assign madm_policy = slot_policy[fin_slot][5:0];
  assign madm_len    = slot_len[fin_slot][31:0];
  assign madm_ctime  = slot_ctime[fin_slot];
  assign madm_clen   = slot_clen[fin_slot][31:0];
  assign madm_tier   = slot_tier[fin_slot][1:0];
  assign madm_rec    = slot_aux[fin_slot];
  assign mres_ready  = fin_state == F_MRES;

  // go and done of the re-striped object

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mgo_valid_r <= 1'b0;
    else if (mgo_load) mgo_valid_r <= 1'b1;
    else if (mgo_ready) mgo_valid_r <= 1'b0;
  end

  always @(posedge clk) begin
    if (mgo_load) begin
      mgo_job_r <= slot_job[mgo_slot];
      mgo_ok_r  <= !slot_corrupt[mgo_slot] && !slot_dma[mgo_slot] && !job_err[slot_job[mgo_slot]];
    end
  end

  assign mgo_valid   = mgo_valid_r;
  assign mgo_job     = mgo_job_r;
  assign mgo_ok      = mgo_ok_r;
  assign mdone_ready = 1'b1;

endmodule
