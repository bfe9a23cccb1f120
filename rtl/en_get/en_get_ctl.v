module en_get_ctl (
    input wire clk,
    input wire rst_n,

    // requests from the host
    input  wire        gadm_valid,
    output wire        gadm_ready,
    input  wire [ 3:0] gadm_job,
    input  wire [ 5:0] gadm_queue,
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
    input  wire [  1:0] dec_par_row,
    input  wire         dec_par_last,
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
    input  wire [  3:0] mres_job,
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
    input  wire [  6:0] rec_dat_bytes,
    input  wire         rec_dat_eop,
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
    input  wire [  6:0] pha_dat_bytes,
    input  wire         pha_dat_eop,
    input  wire         pha_dat_err,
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
    input  wire [  6:0] phb_dat_bytes,
    input  wire         phb_dat_eop,
    input  wire         phb_dat_err,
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

  reg       cpl_valid;
  reg [3:0] cpl_job;

  assign gadm_ready = !cpl_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cpl_valid <= 1'b0;
    else if (gadm_valid && gadm_ready) cpl_valid <= 1'b1;
    else if (gcpl_ready) cpl_valid <= 1'b0;
  end

  always @(posedge clk) begin
    if (gadm_valid && gadm_ready) cpl_job <= gadm_job;
  end

  assign gcpl_valid = cpl_valid;
  assign gcpl_job = cpl_job;
  assign gcpl_status = EN_ST_INVALID;
  assign gcpl_tier = 0;
  assign gcpl_profile = 0;
  assign gcpl_unit = 0;
  assign gcpl_pool = 0;
  assign gcpl_clen = 0;
  assign gcpl_len = 0;
  assign gcpl_result = 0;
  assign gcpl_rel = 0;
  assign gprof_busy = 0;
  assign dec_busy = 0;
  assign dec_cmd_valid = 0;
  assign dec_cmd_check = 0;
  assign dec_cmd_profile = 0;
  assign dec_cmd_erase = 0;
  assign dec_cmd_surv = 0;
  assign dec_dat_valid = 0;
  assign dec_dat_data = 0;
  assign dec_dat_col = 0;
  assign dec_dat_word = 0;
  assign dec_dat_last = 0;
  assign dec_dat_words = 0;
  assign dec_par_ready = 0;
  assign dec_chk_ready = 0;
  assign madm_valid = 0;
  assign madm_job = 0;
  assign madm_policy = 0;
  assign madm_len = 0;
  assign madm_ctime = 0;
  assign madm_clen = 0;
  assign madm_tier = 0;
  assign madm_rec = 0;
  assign mres_ready = 0;
  assign mobj_valid = 0;
  assign mobj_data = 0;
  assign mobj_bytes = 0;
  assign mobj_last = 0;
  assign mobj_job = 0;
  assign mobj_clen = 0;
  assign rec_cmd_valid = 0;
  assign rec_cmd_addr = 0;
  assign rec_cmd_len = 0;
  assign rec_cmd_job = 0;
  assign rec_cmd_tagged = 0;
  assign rec_cmd_eop = 0;
  assign rec_credit = 0;
  assign ver_cmd_valid = 0;
  assign ver_cmd_addr = 0;
  assign ver_cmd_len = 0;
  assign ver_cmd_job = 0;
  assign ver_cmd_tagged = 0;
  assign ver_cmd_eop = 0;
  assign ver_credit = 0;
  assign pha_cmd_valid = 0;
  assign pha_cmd_addr = 0;
  assign pha_cmd_len = 0;
  assign pha_cmd_job = 0;
  assign pha_cmd_tagged = 0;
  assign pha_cmd_eop = 0;
  assign pha_credit = 0;
  assign phb_cmd_valid = 0;
  assign phb_cmd_addr = 0;
  assign phb_cmd_len = 0;
  assign phb_cmd_job = 0;
  assign phb_cmd_tagged = 0;
  assign phb_cmd_eop = 0;
  assign phb_credit = 0;
  assign rpt_cmd_valid = 0;
  assign rpt_cmd_addr = 0;
  assign rpt_cmd_len = 0;
  assign rpt_cmd_job = 0;
  assign rpt_cmd_tagged = 0;
  assign rpt_dat_valid = 0;
  assign rpt_dat_data = 0;
  assign rpt_dat_last = 0;
  assign gjob_valid = 0;
  assign gjob_job = 0;
  assign gjob_sgl = 0;
  assign gjob_sglcnt = 0;
  assign gjob_len = 0;
  assign gjob_clen = 0;
  assign gstr_valid = 0;
  assign gstr_data = 0;
  assign gstr_bytes = 0;
  assign gstr_last = 0;
  assign gend_ready = 0;

endmodule
