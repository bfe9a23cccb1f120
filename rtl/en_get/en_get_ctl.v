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
    input  wire [23:0] prof_cfg_l,
    input  wire [ 7:0] prof_cfg_valid,
    input  wire [511:0] prof_support,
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
    // verilator lint_on UNUSEDSIGNAL
    input  wire         dec_par_last,
    input  wire         dec_chk_valid,
    output wire         dec_chk_ready,
    input  wire [  3:0] dec_chk_bad,
    input  wire         dec_solve_valid,
    input  wire         dec_singular,

    // migrate
    output wire         madm_valid,
    input  wire         madm_ready,
    output wire [  3:0] madm_job,
    output wire [  5:0] madm_policy,
    output wire [ 31:0] madm_len,
    output wire [ 63:0] madm_ctime,
    output wire [ 31:0] madm_clen,
    output wire [  1:0] madm_tier,
    output wire         madm_fmt,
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
    input  wire [ 31:0] mdone_clen,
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

  // slot table
  wire         free_any;
  wire         free_slot;
  wire         open_valid;
  wire         open_ok;
  wire         open_scrub;
  wire         open_mig;
  wire         rec_slot;
  wire         rec_beat_valid;
  wire [  2:0] rec_beat_index;
  wire         rec_busy;
  wire         rec_check;
  wire         rec_check_dma;
  wire         rec_check_invalid;
  wire         rec_push_valid;
  wire         rec_push_bypass;
  wire         fin_idle;
  wire         fin_slot;
  wire         fin_eval;
  wire         fin_eval_dma;
  wire         fin_eval_unrec;
  wire [ 19:0] fin_eval_erase;
  wire [ 19:0] fin_eval_fail;
  wire [ 19:0] fin_eval_surv;
  wire         fin_push;
  wire         fin_push_rs;
  wire         fin_push_mask_wait;
  wire         fin_mres;
  wire         pha_mask_valid;
  wire         pha_mask_slot;
  wire [ 19:0] pha_mask_fail;
  wire         phb_done_valid;
  wire         phb_done_corrupt;
  wire         phb_done_err;
  wire [ 31:0] phb_done_count;
  wire         phb_slot;
  wire         pha_slot;
  wire         ver_slot;
  wire         cpl_load;
  wire         cpl_slot;
  wire         mgo_load;
  wire         mgo_slot;
  wire         mig_any;
  wire [  4:0] ver_hdl_shard;
  wire [  4:0] ver_chk_shard;
  wire [  4:0] pha_hdl_shard;
  wire         pha_crc_slot;
  wire [  4:0] pha_crc_shard;
  wire [  4:0] phb_hdl_shard;
  wire [  4:0] phb_crc_shard;
  wire [ 63:0] ver_hdl_addr;
  wire [ 31:0] ver_hdl_crc;
  wire [ 31:0] ver_chk_crc;
  wire [ 63:0] pha_hdl_addr;
  wire [ 31:0] pha_crc_value;
  wire [ 63:0] phb_hdl_addr;
  wire [ 31:0] phb_crc_value;
  wire [  1:0] slot_used;
  wire [  1:0] slot_ready;
  // verilator lint_off UNUSEDSIGNAL
  // read by the bound checker only
  wire [  1:0] slot_busy;
  // verilator lint_on UNUSEDSIGNAL
  wire [  1:0] slot_scrub;
  wire [  1:0] slot_invalid;
  wire [  1:0] slot_dma;
  wire [  1:0] slot_unrec;
  wire [  1:0] slot_corrupt;
  wire [  1:0] slot_rs;
  wire [  1:0] slot_solved;
  wire [  1:0] slot_singular;
  wire         solve_take;
  wire         solve_slot;
  wire         solve_singular;
  wire [  1:0] slot_decoded;
  wire [  1:0] slot_gend;
  wire [  1:0] slot_bdone;
  wire [  1:0] slot_mask_wait;
  wire [  1:0] slot_rec_ok;
  wire [  1:0] slot_mig;
  wire [  1:0] slot_rel;
  wire [  1:0] slot_refused;
  wire [  1:0] slot_mgo;
  wire [  1:0] slot_mdone;
  wire [  1:0] slot_mdone_ok;
  wire [ 15:0] slot_policy;
  wire [127:0] slot_ctime;
  wire [ 15:0] slot_mstatus;
  wire [  3:0] slot_ntier;
  wire [  5:0] slot_nprofile;
  wire [  3:0] slot_nunit;
  wire [  7:0] slot_npool;
  wire [  9:0] slot_nk;
  wire [  5:0] slot_nm;
  wire [ 63:0] slot_nclen;
  wire [  7:0] slot_job;
  wire [127:0] slot_sgl;
  wire [ 31:0] slot_sglcnt;
  wire [ 39:0] slot_named;
  wire [127:0] slot_aux;
  wire [ 63:0] slot_auxlen;
  wire [ 15:0] slot_version;
  wire [ 15:0] slot_profile;
  wire [ 15:0] slot_k;
  wire [ 15:0] slot_m;
  wire [ 15:0] slot_l;
  wire [ 15:0] slot_tier;
  wire [ 15:0] slot_pool;
  wire [ 15:0] slot_unit;
  wire [  1:0] slot_format;
  wire [127:0] slot_len;
  wire [127:0] slot_clen;
  wire [ 39:0] slot_erase;
  wire [ 39:0] slot_surv;
  wire [ 39:0] slot_fail;
  wire [ 63:0] slot_count;

  en_get_ctl_slot u_slot (
      .clk               (clk),
      .rst_n             (rst_n),
      .free_any          (free_any),
      .free_slot         (free_slot),
      .open_valid        (open_valid),
      .open_ok           (open_ok),
      .open_scrub        (open_scrub),
      .open_mig          (open_mig),
      .open_job          (gadm_job),
      .open_sgl          (gadm_sgl),
      .open_sglcnt       (gadm_sglcnt),
      .open_erase        (gadm_erase),
      .open_aux          (gadm_aux),
      .open_auxlen       (gadm_auxlen),
      .rec_slot          (rec_slot),
      .rec_beat_valid    (rec_beat_valid),
      .rec_beat_index    (rec_beat_index),
      .rec_beat_data     (rec_dat_data),
      .rec_beat_err      (rec_dat_err),
      .rec_busy          (rec_busy),
      .rec_check         (rec_check),
      .rec_check_dma     (rec_check_dma),
      .rec_check_invalid (rec_check_invalid),
      .fin_slot          (fin_slot),
      .fin_eval          (fin_eval),
      .fin_eval_dma      (fin_eval_dma),
      .fin_eval_unrec    (fin_eval_unrec),
      .fin_eval_erase    (fin_eval_erase),
      .fin_eval_fail     (fin_eval_fail),
      .fin_eval_surv     (fin_eval_surv),
      .fin_push          (fin_push),
      .fin_push_rs       (fin_push_rs),
      .fin_push_mask_wait(fin_push_mask_wait),
      .fin_mres          (fin_mres),
      .mres_status       (mres_status),
      .mres_tier         (mres_tier),
      .mres_profile      (mres_profile),
      .mres_unit         (mres_unit),
      .mres_pool         (mres_pool),
      .mres_k            (mres_k),
      .mres_m            (mres_m),
      .mask_valid        (pha_mask_valid),
      .mask_slot         (pha_mask_slot),
      .mask_fail         (pha_mask_fail),
      .solve_valid       (solve_take),
      .solve_slot        (solve_slot),
      .solve_singular    (solve_singular),
      .done_valid        (phb_done_valid),
      .done_slot         (phb_slot),
      .done_corrupt      (phb_done_corrupt),
      .done_err          (phb_done_err),
      .done_count        (phb_done_count),
      .gend_valid        (gend_valid),
      .gend_job          (gend_job),
      .gend_status       (gend_status),
      .mdone_valid       (mdone_valid),
      .mdone_job         (mdone_job),
      .mdone_ok          (mdone_ok),
      .mdone_clen        (mdone_clen),
      .cpl_load          (cpl_load),
      .cpl_slot          (cpl_slot),
      .mgo_load          (mgo_load),
      .mgo_slot          (mgo_slot),
      .tab_used          (slot_used),
      .tab_ready         (slot_ready),
      .tab_busy          (slot_busy),
      .tab_scrub         (slot_scrub),
      .tab_invalid       (slot_invalid),
      .tab_dma           (slot_dma),
      .tab_unrec         (slot_unrec),
      .tab_corrupt       (slot_corrupt),
      .tab_rs            (slot_rs),
      .tab_solved        (slot_solved),
      .tab_singular      (slot_singular),
      .tab_decoded       (slot_decoded),
      .tab_gend          (slot_gend),
      .tab_bdone         (slot_bdone),
      .tab_mask_wait     (slot_mask_wait),
      .tab_rec_ok        (slot_rec_ok),
      .tab_mig           (slot_mig),
      .tab_rel           (slot_rel),
      .tab_refused       (slot_refused),
      .tab_mgo           (slot_mgo),
      .tab_mdone         (slot_mdone),
      .tab_mdone_ok      (slot_mdone_ok),
      .tab_policy        (slot_policy),
      .tab_ctime         (slot_ctime),
      .tab_mstatus       (slot_mstatus),
      .tab_ntier         (slot_ntier),
      .tab_nprofile      (slot_nprofile),
      .tab_nunit         (slot_nunit),
      .tab_npool         (slot_npool),
      .tab_nk            (slot_nk),
      .tab_nm            (slot_nm),
      .tab_nclen         (slot_nclen),
      .tab_job           (slot_job),
      .tab_sgl           (slot_sgl),
      .tab_sglcnt        (slot_sglcnt),
      .tab_named         (slot_named),
      .tab_aux           (slot_aux),
      .tab_auxlen        (slot_auxlen),
      .tab_version       (slot_version),
      .tab_profile       (slot_profile),
      .tab_k             (slot_k),
      .tab_m             (slot_m),
      .tab_l             (slot_l),
      .tab_tier          (slot_tier),
      .tab_pool          (slot_pool),
      .tab_unit          (slot_unit),
      .tab_format        (slot_format),
      .tab_len           (slot_len),
      .tab_clen          (slot_clen),
      .tab_erase         (slot_erase),
      .tab_surv          (slot_surv),
      .tab_fail          (slot_fail),
      .tab_count         (slot_count),
      .ver_hdl_index     ({ver_slot, ver_hdl_shard}),
      .ver_hdl_addr      (ver_hdl_addr),
      .ver_hdl_crc       (ver_hdl_crc),
      .ver_chk_index     ({ver_slot, ver_chk_shard}),
      .ver_chk_crc       (ver_chk_crc),
      .pha_hdl_index     ({pha_slot, pha_hdl_shard}),
      .pha_hdl_addr      (pha_hdl_addr),
      .pha_crc_index     ({pha_crc_slot, pha_crc_shard}),
      .pha_crc_value     (pha_crc_value),
      .phb_hdl_index     ({phb_slot, phb_hdl_shard}),
      .phb_hdl_addr      (phb_hdl_addr),
      .phb_crc_index     ({phb_slot, phb_crc_shard}),
      .phb_crc_value     (phb_crc_value),
      .gprof_busy        (gprof_busy)
  );

  assign gend_ready = 1'b1;

  // record stage
  wire ver_start_ready;
  wire ver_done_valid;
  wire ver_done_ready;
  wire [19:0] ver_done_fail;
  wire ver_done_err;
  wire rec_push_ready = fin_idle && ver_start_ready && !(rec_push_bypass && ver_done_valid);
  wire ver_start = rec_push_valid && !rec_push_bypass && fin_idle;

  // a get whose named erasures hold a data shard starts phase a on them while its verify pass
  // runs, when the decode side is empty, so that the early stripe is the next one en_rs returns
  wire pha_early;
  wire pha_start_ready;
  wire pha_q_valid;
  wire phb_start_ready;
  wire phb_q_valid;
  reg  [2:0] par_drop;
  wire [19:0] rec_data_mask = ~(20'hFFFFF << slot_k[rec_slot*8+:5]);
  wire        early_valid = ver_start && ver_start_ready && !slot_scrub[rec_slot] &&
                            !slot_mig[rec_slot] &&
                            (slot_named[rec_slot*20+:20] & rec_data_mask) != 20'd0 &&
                            pha_start_ready && !pha_early && !pha_q_valid &&
                            phb_start_ready && !phb_q_valid && par_drop == 3'd0;

  en_get_ctl_rec u_rec (
      .clk           (clk),
      .rst_n         (rst_n),
      .gadm_valid    (gadm_valid),
      .gadm_ready    (gadm_ready),
      .gadm_op       (gadm_op),
      .gadm_rec      (gadm_rec),
      .gadm_aux      (gadm_aux[5:0]),
      .free_any      (free_any),
      .free_slot     (free_slot),
      .open_valid    (open_valid),
      .open_ok       (open_ok),
      .open_scrub    (open_scrub),
      .open_mig      (open_mig),
      .slot          (rec_slot),
      .info_job      (slot_job[rec_slot*4+:4]),
      .info_version  (slot_version[rec_slot*8+:8]),
      .info_profile  (slot_profile[rec_slot*8+:8]),
      .info_k        (slot_k[rec_slot*8+:8]),
      .info_m        (slot_m[rec_slot*8+:8]),
      .info_l        (slot_l[rec_slot*8+:8]),
      .info_unit     (slot_unit[rec_slot*8+:8]),
      .info_len      (slot_len[rec_slot*64+:64]),
      .info_clen     (slot_clen[rec_slot*64+:64]),
      .info_scrub    (slot_scrub[rec_slot]),
      .info_dma      (slot_dma[rec_slot]),
      .prof_cfg_k    (prof_cfg_k),
      .prof_cfg_m    (prof_cfg_m),
      .prof_cfg_l    (prof_cfg_l),
      .prof_cfg_valid(prof_cfg_valid),
      .job_err       (job_err),
      .beat_valid    (rec_beat_valid),
      .beat_index    (rec_beat_index),
      .busy_valid    (rec_busy),
      .check_valid   (rec_check),
      .check_dma     (rec_check_dma),
      .check_invalid (rec_check_invalid),
      .push_valid    (rec_push_valid),
      .push_bypass   (rec_push_bypass),
      .push_ready    (rec_push_ready),
      .rec_cmd_valid (rec_cmd_valid),
      .rec_cmd_ready (rec_cmd_ready),
      .rec_cmd_addr  (rec_cmd_addr),
      .rec_cmd_len   (rec_cmd_len),
      .rec_cmd_job   (rec_cmd_job),
      .rec_cmd_tagged(rec_cmd_tagged),
      .rec_cmd_eop   (rec_cmd_eop),
      .rec_dat_valid (rec_dat_valid),
      .rec_credit    (rec_credit)
  );

  // verify result and its repair plan
  wire pha_q_ready;
  wire phb_q_ready;
  wire fin_push_redo;
  wire fin_early_go;
  // verilator lint_off UNUSEDSIGNAL
  // read by the bound checker only
  wire fin_early;
  wire plan_ready;
  // verilator lint_on UNUSEDSIGNAL
  wire plan_valid;
  wire [4:0] plan_k;
  wire [2:0] plan_m;
  wire [2:0] plan_l;
  wire [63:0] plan_support;
  wire [19:0] plan_erased;
  wire plan_res_valid;
  wire plan_res_ready;
  wire plan_res_unrec;
  // verilator lint_off UNUSEDSIGNAL
  // the survivor set names the chosen rows, which is all that en_rs is given
  wire [3:0] plan_res_rows;
  // verilator lint_on UNUSEDSIGNAL
  wire [19:0] plan_res_surv;

  en_get_ctl_fin u_fin (
      .clk           (clk),
      .rst_n         (rst_n),
      .ver_valid     (ver_done_valid),
      .ver_ready     (ver_done_ready),
      .ver_slot      (ver_slot),
      .ver_fail      (ver_done_fail),
      .ver_err       (ver_done_err),
      .bypass_valid  (rec_push_valid && rec_push_bypass && ver_start_ready),
      .bypass_slot   (rec_slot),
      .early_valid   (early_valid),
      .early_slot    (rec_slot),
      .idle          (fin_idle),
      .slot          (fin_slot),
      .info_job      (slot_job[fin_slot*4+:4]),
      .info_k        (slot_k[fin_slot*8+:5]),
      .info_m        (slot_m[fin_slot*8+:3]),
      .info_l        (slot_l[fin_slot*8+:3]),
      .info_profile  (slot_profile[fin_slot*8+:3]),
      .info_scrub    (slot_scrub[fin_slot]),
      .info_mig      (slot_mig[fin_slot]),
      .info_named    (slot_named[fin_slot*20+:20]),
      .info_policy   (slot_policy[fin_slot*8+:6]),
      .info_len      (slot_len[fin_slot*64+:32]),
      .info_ctime    (slot_ctime[fin_slot*64+:64]),
      .info_clen     (slot_clen[fin_slot*64+:32]),
      .info_tier     (slot_tier[fin_slot*8+:2]),
      .info_fmt      (slot_format[fin_slot]),
      .info_aux      (slot_aux[fin_slot*64+:64]),
      .prof_support  (prof_support),
      .job_err       (job_err),
      .eval_valid    (fin_eval),
      .eval_dma      (fin_eval_dma),
      .eval_unrec    (fin_eval_unrec),
      .eval_erase    (fin_eval_erase),
      .eval_fail     (fin_eval_fail),
      .eval_surv     (fin_eval_surv),
      .mres_take     (fin_mres),
      .plan_valid    (plan_valid),
      .plan_k        (plan_k),
      .plan_m        (plan_m),
      .plan_l        (plan_l),
      .plan_support  (plan_support),
      .plan_erased   (plan_erased),
      .res_valid     (plan_res_valid),
      .res_ready     (plan_res_ready),
      .res_unrecoverable(plan_res_unrec),
      .res_survivors (plan_res_surv),
      .pha_ready     (pha_q_ready),
      .phb_ready     (phb_q_ready),
      .push_valid    (fin_push),
      .push_rs       (fin_push_rs),
      .push_redo     (fin_push_redo),
      .push_mask_wait(fin_push_mask_wait),
      .early_go      (fin_early_go),
      .early         (fin_early),
      .madm_valid    (madm_valid),
      .madm_ready    (madm_ready),
      .madm_job      (madm_job),
      .madm_policy   (madm_policy),
      .madm_len      (madm_len),
      .madm_ctime    (madm_ctime),
      .madm_clen     (madm_clen),
      .madm_tier     (madm_tier),
      .madm_fmt      (madm_fmt),
      .madm_rec      (madm_rec),
      .mres_valid    (mres_valid),
      .mres_ready    (mres_ready),
      .mres_status   (mres_status)
  );

  en_get_plan u_plan (
      .clk              (clk),
      .rst_n            (rst_n),
      .plan_valid       (plan_valid),
      .plan_ready       (plan_ready),
      .plan_k           (plan_k),
      .plan_m           (plan_m),
      .plan_l           (plan_l),
      .plan_support     (plan_support),
      .plan_erased      (plan_erased),
      .res_valid        (plan_res_valid),
      .res_ready        (plan_res_ready),
      .res_unrecoverable(plan_res_unrec),
      .res_rows         (plan_res_rows),
      .res_survivors    (plan_res_surv)
  );

  // decode queues
  wire pha_q_slot;
  wire pha_q_redo;
  wire phb_q_slot;
  wire [1:0] pha_q_count_unused;
  wire [1:0] phb_q_count_unused;

  en_fifo #(
      .WIDTH(2),
      .DEPTH(2)
  ) u_pha_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fin_push && fin_push_rs),
      .in_ready (pha_q_ready),
      .in_data  ({fin_push_redo, fin_slot}),
      .out_valid(pha_q_valid),
      .out_ready(pha_start_ready),
      .out_data ({pha_q_redo, pha_q_slot}),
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
      .out_ready(phb_start_ready && par_drop == 3'd0),
      .out_data (phb_q_slot),
      .count    (phb_q_count_unused)
  );

  // rows of an early stripe whose erasure set changed, or whose job does not decode, are
  // dropped ahead of phase b while phase b is idle
  wire [2:0] pha_early_rows;
  reg        drop_abort;
  wire       early_same = pha_early && pha_slot == fin_slot;
  wire       pha_early_start = fin_early_go && pha_start_ready && !pha_early && !pha_q_valid;
  wire       pha_cmd_slot;
  wire       pha_cmd_early;
  wire       early_abort = fin_eval && (fin_eval_dma || fin_eval_unrec) && early_same;
  wire       early_redo = fin_push && fin_push_redo && early_same;
  wire       drop_active = par_drop != 3'd0 && phb_start_ready;
  wire       drop_row = drop_active && dec_par_valid && dec_par_last;
  wire       drop_end = drop_row && par_drop == 3'd1 && drop_abort;
  wire       phb_par_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      par_drop   <= 3'd0;
      drop_abort <= 1'b0;
    end else begin
      if (early_abort || early_redo) begin
        par_drop   <= pha_early_rows;
        drop_abort <= early_abort;
      end else if (drop_row) begin
        par_drop <= par_drop - 3'd1;
      end
    end
  end

  assign dec_par_ready = drop_active || phb_par_ready;

  // decoder role in progress
  wire       pha_rs_start;
  reg  [1:0] rs_jobs;
  reg        dec_busy_r;
  wire       rs_end = phb_done_valid && slot_rs[phb_slot] || drop_end;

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

  // en_rs ends the setup of a command before it takes the next one, so each setup result belongs
  // to the last command sent. the slot comes with the command, because the phase a walk may
  // already be on the next job
  reg  solve_cmd_slot;
  reg  solve_cmd_early;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solve_cmd_slot  <= 1'b0;
      solve_cmd_early <= 1'b0;
    end else if (dec_cmd_valid && dec_cmd_ready) begin
      solve_cmd_slot  <= pha_cmd_slot;
      solve_cmd_early <= pha_cmd_early;
    end
  end

  // the result of an early stripe counts only once the verify pass keeps the named erasures.
  // until then it is held here, and it is dropped when stripe 0 is sent again or the job ends
  // without a decode, so that a stale singular result neither ends the job nor frees its gjob
  wire early_keep = fin_push && !fin_push_redo && early_same;
  wire early_void = early_redo || early_abort;
  wire solve_early = dec_solve_valid && solve_cmd_early;
  reg  early_kept;
  reg  early_stale;
  reg  early_held;
  reg  early_held_singular;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_kept          <= 1'b0;
      early_stale         <= 1'b0;
      early_held          <= 1'b0;
      early_held_singular <= 1'b0;
    end else begin
      if (pha_early_start) begin
        early_kept  <= 1'b0;
        early_stale <= 1'b0;
      end else if (early_keep) begin
        early_kept <= 1'b1;
      end else if (early_void) begin
        early_stale <= 1'b1;
      end
      if (pha_early_start || early_keep || early_void) begin
        early_held <= 1'b0;
      end else if (solve_early && !early_kept && !early_stale) begin
        early_held          <= 1'b1;
        early_held_singular <= dec_singular;
      end
    end
  end

  wire solve_now = dec_solve_valid &&
      (!solve_cmd_early || early_kept || early_keep) &&
      !(solve_cmd_early && (early_stale || early_void));
  wire solve_late = early_keep && early_held;

  assign solve_take     = solve_now || solve_late;
  assign solve_slot     = solve_now ? solve_cmd_slot : pha_slot;
  assign solve_singular = solve_now ? dec_singular : early_held_singular;

  // completion
  en_get_ctl_cpl u_cpl (
      .clk          (clk),
      .rst_n        (rst_n),
      .tab_used     (slot_used),
      .tab_ready    (slot_ready),
      .tab_scrub    (slot_scrub),
      .tab_invalid  (slot_invalid),
      .tab_dma      (slot_dma),
      .tab_unrec    (slot_unrec),
      .tab_corrupt  (slot_corrupt),
      .tab_singular (slot_singular),
      .tab_decoded  (slot_decoded),
      .tab_gend     (slot_gend),
      .tab_bdone    (slot_bdone),
      .tab_mask_wait(slot_mask_wait),
      .tab_rec_ok   (slot_rec_ok),
      .tab_mig      (slot_mig),
      .tab_rel      (slot_rel),
      .tab_refused  (slot_refused),
      .tab_mgo      (slot_mgo),
      .tab_mdone    (slot_mdone),
      .tab_mdone_ok (slot_mdone_ok),
      .tab_hold     ({pha_early && pha_slot, pha_early && !pha_slot}),
      .slot         (cpl_slot),
      .load         (cpl_load),
      .info_job     (slot_job[cpl_slot*4+:4]),
      .info_mstatus (slot_mstatus[cpl_slot*8+:8]),
      .info_tier    (slot_tier[cpl_slot*8+:2]),
      .info_profile (slot_profile[cpl_slot*8+:3]),
      .info_unit    (slot_unit[cpl_slot*8+:2]),
      .info_pool    (slot_pool[cpl_slot*8+:4]),
      .info_clen    (slot_clen[cpl_slot*64+:32]),
      .info_len     (slot_len[cpl_slot*64+:32]),
      .info_ntier   (slot_ntier[cpl_slot*2+:2]),
      .info_nprofile(slot_nprofile[cpl_slot*3+:3]),
      .info_nunit   (slot_nunit[cpl_slot*2+:2]),
      .info_npool   (slot_npool[cpl_slot*4+:4]),
      .info_nk      (slot_nk[cpl_slot*5+:5]),
      .info_nm      (slot_nm[cpl_slot*3+:3]),
      .info_nclen   (slot_nclen[cpl_slot*32+:32]),
      .info_erase   (slot_erase[cpl_slot*20+:20]),
      .info_surv    (slot_surv[cpl_slot*20+:20]),
      .info_fail    (slot_fail[cpl_slot*20+:20]),
      .info_count   (slot_count[cpl_slot*32+:32]),
      .info_auxlen  (slot_auxlen[cpl_slot*32+:32]),
      .job_err      (job_err),
      .gcpl_valid   (gcpl_valid),
      .gcpl_ready   (gcpl_ready),
      .gcpl_job     (gcpl_job),
      .gcpl_status  (gcpl_status),
      .gcpl_tier    (gcpl_tier),
      .gcpl_profile (gcpl_profile),
      .gcpl_unit    (gcpl_unit),
      .gcpl_pool    (gcpl_pool),
      .gcpl_clen    (gcpl_clen),
      .gcpl_len     (gcpl_len),
      .gcpl_result  (gcpl_result),
      .gcpl_rel     (gcpl_rel),
      .mgo_slot     (mgo_slot),
      .mgo_load     (mgo_load),
      .mgo_info_job (slot_job[mgo_slot*4+:4]),
      .mgo_valid    (mgo_valid),
      .mgo_ready    (mgo_ready),
      .mgo_job      (mgo_job),
      .mgo_ok       (mgo_ok),
      .mig_any      (mig_any)
  );

  assign mig_busy    = mig_any;
  assign mdone_ready = 1'b1;

  // verify pass
  en_get_ctl_ver u_ver (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (ver_start),
      .start_ready   (ver_start_ready),
      .start_slot    (rec_slot),
      .slot          (ver_slot),
      .info_job      (slot_job[ver_slot*4+:4]),
      .info_k        (slot_k[ver_slot*8+:5]),
      .info_m        (slot_m[ver_slot*8+:3]),
      .info_unit     (slot_unit[ver_slot*8+:2]),
      .info_clen     (slot_clen[ver_slot*64+:32]),
      .info_skip     (slot_scrub[ver_slot] ? 20'd0 : slot_named[ver_slot*20+:20]),
      .hdl_shard     (ver_hdl_shard),
      .hdl_addr      (ver_hdl_addr),
      .hdl_crc       (ver_hdl_crc),
      .chk_shard     (ver_chk_shard),
      .chk_crc       (ver_chk_crc),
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
      .done_ready    (ver_done_ready),
      .done_fail     (ver_done_fail),
      .done_err      (ver_done_err)
  );

  // decode phase a

  en_get_ctl_pha u_pha (
      .clk            (clk),
      .rst_n          (rst_n),
      .start_valid    (pha_q_valid),
      .start_ready    (pha_start_ready),
      .start_slot     (pha_q_slot),
      .start_redo     (pha_q_redo),
      .slot           (pha_slot),
      .early_valid    (pha_early_start),
      .early_slot     (fin_slot),
      .early_abort    (early_abort),
      .early          (pha_early),
      .early_rows     (pha_early_rows),
      .info_job       (slot_job[pha_slot*4+:4]),
      .info_k         (slot_k[pha_slot*8+:5]),
      .info_m         (slot_m[pha_slot*8+:3]),
      .info_unit      (slot_unit[pha_slot*8+:2]),
      .info_profile   (slot_profile[pha_slot*8+:3]),
      .info_clen      (slot_clen[pha_slot*64+:32]),
      .info_check     (slot_scrub[pha_slot]),
      .info_erase     (slot_erase[pha_slot*20+:16]),
      .info_surv      (slot_surv[pha_slot*20+:20]),
      .rs_start       (pha_rs_start),
      .dec_busy       (dec_busy_r),
      .enc_borrow     (enc_borrow),
      .hdl_shard      (pha_hdl_shard),
      .hdl_addr       (pha_hdl_addr),
      .crc_slot       (pha_crc_slot),
      .crc_shard      (pha_crc_shard),
      .crc_value      (pha_crc_value),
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
      .dec_cmd_slot   (pha_cmd_slot),
      .dec_cmd_early  (pha_cmd_early),
      .dec_dat_valid  (dec_dat_valid),
      .dec_dat_ready  (dec_dat_ready),
      .dec_dat_data   (dec_dat_data),
      .dec_dat_col    (dec_dat_col),
      .dec_dat_word   (dec_dat_word),
      .dec_dat_last   (dec_dat_last),
      .dec_dat_words  (dec_dat_words)
  );

  // decode phase b

  en_get_ctl_phb u_phb (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (phb_q_valid && par_drop == 3'd0),
      .start_ready   (phb_start_ready),
      .start_slot    (phb_q_slot),
      .slot          (phb_slot),
      .info_job      (slot_job[phb_slot*4+:4]),
      .info_k        (slot_k[phb_slot*8+:5]),
      .info_m        (slot_m[phb_slot*8+:3]),
      .info_unit     (slot_unit[phb_slot*8+:2]),
      .info_clen     (slot_clen[phb_slot*64+:32]),
      .info_len      (slot_len[phb_slot*64+:32]),
      .info_sgl      (slot_sgl[phb_slot*64+:64]),
      .info_sglcnt   (slot_sglcnt[phb_slot*16+:16]),
      .info_check    (slot_scrub[phb_slot]),
      .info_mig      (slot_mig[phb_slot]),
      .info_erase    (slot_erase[phb_slot*20+:20]),
      .info_solve    (!slot_rs[phb_slot] || slot_solved[phb_slot]),
      .info_singular (slot_singular[phb_slot]),
      .info_aux      (slot_aux[phb_slot*64+:64]),
      .info_auxlen   (slot_auxlen[phb_slot*32+:32]),
      .hdl_shard     (phb_hdl_shard),
      .hdl_addr      (phb_hdl_addr),
      .crc_shard     (phb_crc_shard),
      .crc_value     (phb_crc_value),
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
      .dec_par_valid (dec_par_valid && !drop_active),
      .dec_par_ready (phb_par_ready),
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

endmodule
