module en_get_ctl_slot (
    input wire clk,
    input wire rst_n,

    // intake
    output wire         free_any,
    output wire         free_slot,
    input  wire         open_valid,
    input  wire         open_ok,
    input  wire         open_scrub,
    input  wire         open_mig,
    input  wire [  3:0] open_job,
    input  wire [ 63:0] open_sgl,
    input  wire [ 15:0] open_sglcnt,
    input  wire [ 19:0] open_erase,
    input  wire [ 63:0] open_aux,
    input  wire [ 31:0] open_auxlen,

    // record stage
    input  wire         rec_slot,
    input  wire         rec_beat_valid,
    input  wire [  2:0] rec_beat_index,
    input  wire [511:0] rec_beat_data,
    input  wire         rec_beat_err,
    input  wire         rec_busy,
    input  wire         rec_check,
    input  wire         rec_check_dma,
    input  wire         rec_check_invalid,

    // verify result stage
    input  wire         fin_slot,
    input  wire         fin_eval,
    input  wire         fin_eval_dma,
    input  wire         fin_eval_unrec,
    input  wire [ 19:0] fin_eval_erase,
    input  wire [ 19:0] fin_eval_fail,
    input  wire [ 19:0] fin_eval_surv,
    input  wire         fin_push,
    input  wire         fin_push_rs,
    input  wire         fin_push_mask_wait,
    input  wire         fin_mres,
    input  wire [  7:0] mres_status,
    input  wire [  1:0] mres_tier,
    input  wire [  2:0] mres_profile,
    input  wire [  1:0] mres_unit,
    input  wire [  3:0] mres_pool,
    input  wire [  4:0] mres_k,
    input  wire [  2:0] mres_m,

    // check results of phase a
    input wire        mask_valid,
    input wire        mask_slot,
    input wire [19:0] mask_fail,

    // setup results of en_rs
    input wire solve_valid,
    input wire solve_slot,
    input wire solve_singular,

    // phase b results
    input wire        done_valid,
    input wire        done_slot,
    input wire        done_corrupt,
    input wire        done_err,
    input wire [31:0] done_count,

    // output part and re-stripe results
    input wire       gend_valid,
    input wire [3:0] gend_job,
    input wire [7:0] gend_status,
    input wire        mdone_valid,
    input wire [ 3:0] mdone_job,
    input wire        mdone_ok,
    input wire [31:0] mdone_clen,

    // completion
    input wire cpl_load,
    input wire cpl_slot,
    input wire mgo_load,
    input wire mgo_slot,

    // flags
    output wire [1:0] tab_used,
    output wire [1:0] tab_ready,
    output wire [1:0] tab_busy,
    output wire [1:0] tab_scrub,
    output wire [1:0] tab_invalid,
    output wire [1:0] tab_dma,
    output wire [1:0] tab_unrec,
    output wire [1:0] tab_corrupt,
    output wire [1:0] tab_rs,
    output wire [1:0] tab_solved,
    output wire [1:0] tab_singular,
    output wire [1:0] tab_decoded,
    output wire [1:0] tab_gend,
    output wire [1:0] tab_bdone,
    output wire [1:0] tab_mask_wait,
    output wire [1:0] tab_rec_ok,
    output wire [1:0] tab_mig,
    output wire [1:0] tab_rel,
    output wire [1:0] tab_refused,
    output wire [1:0] tab_mgo,
    output wire [1:0] tab_mdone,
    output wire [1:0] tab_mdone_ok,

    // fields, slot 1 above slot 0
    output wire [ 15:0] tab_policy,
    output wire [127:0] tab_ctime,
    output wire [ 15:0] tab_mstatus,
    output wire [  3:0] tab_ntier,
    output wire [  5:0] tab_nprofile,
    output wire [  3:0] tab_nunit,
    output wire [  7:0] tab_npool,
    output wire [  9:0] tab_nk,
    output wire [  5:0] tab_nm,
    output wire [ 63:0] tab_nclen,
    output wire [  7:0] tab_job,
    output wire [127:0] tab_sgl,
    output wire [ 31:0] tab_sglcnt,
    output wire [ 39:0] tab_named,
    output wire [127:0] tab_aux,
    output wire [ 63:0] tab_auxlen,
    output wire [ 15:0] tab_version,
    output wire [ 15:0] tab_profile,
    output wire [ 15:0] tab_k,
    output wire [ 15:0] tab_m,
    output wire [ 15:0] tab_l,
    output wire [ 15:0] tab_tier,
    output wire [ 15:0] tab_pool,
    output wire [ 15:0] tab_unit,
    output wire [  1:0] tab_format,
    output wire [127:0] tab_len,
    output wire [127:0] tab_clen,
    output wire [ 39:0] tab_erase,
    output wire [ 39:0] tab_surv,
    output wire [ 39:0] tab_fail,
    output wire [ 63:0] tab_count,

    // handle and crc lookups, index {slot, shard}
    input  wire [ 5:0] ver_hdl_index,
    output wire [63:0] ver_hdl_addr,
    output wire [31:0] ver_hdl_crc,
    input  wire [ 5:0] ver_chk_index,
    output wire [31:0] ver_chk_crc,
    input  wire [ 5:0] pha_hdl_index,
    output wire [63:0] pha_hdl_addr,
    input  wire [ 5:0] pha_crc_index,
    output wire [31:0] pha_crc_value,
    input  wire [ 5:0] phb_hdl_index,
    output wire [63:0] phb_hdl_addr,
    input  wire [ 5:0] phb_crc_index,
    output wire [31:0] phb_crc_value,

    // profiles in use
    output reg [7:0] gprof_busy
);

  // verilator lint_off UNUSEDPARAM
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer SLOTS = 2;
  localparam integer HDL_N = SLOTS * 32;

  integer             i;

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
  reg     [SLOTS-1:0] slot_solved;
  reg     [SLOTS-1:0] slot_singular;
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
  reg     [     31:0] slot_nclen     [0:SLOTS-1];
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
  reg     [      7:0] slot_l         [0:SLOTS-1];
  reg     [      7:0] slot_tier      [0:SLOTS-1];
  reg     [      7:0] slot_pool      [0:SLOTS-1];
  reg     [      7:0] slot_unit      [0:SLOTS-1];
  reg     [SLOTS-1:0] slot_format;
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

  // free slot, lowest first
  assign free_any  = !slot_used[0] || !slot_used[1];
  assign free_slot = slot_used[0];

  // slots that results belong to
  wire gend_slot = !(slot_used[0] && slot_job[0] == gend_job && slot_decoded[0]);
  wire mdone_slot = !(slot_used[0] && slot_rel[0] && slot_job[0] == mdone_job);

  // flags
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
      slot_solved    <= {SLOTS{1'b0}};
      slot_singular  <= {SLOTS{1'b0}};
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
      if (open_valid) begin
        slot_used[free_slot]      <= 1'b1;
        slot_busy[free_slot]      <= 1'b0;
        slot_unknown[free_slot]   <= open_ok;
        slot_ready[free_slot]     <= !open_ok;
        slot_scrub[free_slot]     <= open_scrub;
        slot_invalid[free_slot]   <= !open_ok;
        slot_dma[free_slot]       <= 1'b0;
        slot_unrec[free_slot]     <= 1'b0;
        slot_corrupt[free_slot]   <= 1'b0;
        slot_rs[free_slot]        <= 1'b0;
        slot_solved[free_slot]    <= 1'b0;
        slot_singular[free_slot]  <= 1'b0;
        slot_decoded[free_slot]   <= 1'b0;
        slot_gend[free_slot]      <= 1'b0;
        slot_bdone[free_slot]     <= 1'b0;
        slot_mask_wait[free_slot] <= 1'b0;
        slot_mig[free_slot]       <= open_mig;
        slot_rel[free_slot]       <= 1'b0;
        slot_refused[free_slot]   <= 1'b0;
        slot_mgo[free_slot]       <= 1'b0;
        slot_mdone[free_slot]     <= 1'b0;
        slot_mdone_ok[free_slot]  <= 1'b0;
        slot_rec_ok[free_slot]    <= 1'b0;
      end
      if (rec_beat_valid && rec_beat_err) slot_dma[rec_slot] <= 1'b1;
      if (rec_busy) begin
        slot_busy[rec_slot]    <= slot_profile[rec_slot] < 8'd8;
        slot_unknown[rec_slot] <= 1'b0;
      end
      if (rec_check) begin
        if (rec_check_dma) begin
          slot_dma[rec_slot]   <= 1'b1;
          slot_ready[rec_slot] <= 1'b1;
        end else if (rec_check_invalid) begin
          slot_invalid[rec_slot] <= 1'b1;
          slot_ready[rec_slot]   <= 1'b1;
        end else begin
          slot_rec_ok[rec_slot] <= 1'b1;
        end
      end
      if (fin_eval) begin
        if (fin_eval_dma) begin
          slot_dma[fin_slot]   <= 1'b1;
          slot_ready[fin_slot] <= 1'b1;
        end else if (fin_eval_unrec) begin
          slot_unrec[fin_slot] <= 1'b1;
          slot_ready[fin_slot] <= 1'b1;
        end
      end
      if (mask_valid) slot_mask_wait[mask_slot] <= 1'b0;
      if (fin_push) begin
        slot_mask_wait[fin_slot] <= fin_push_mask_wait;
        slot_decoded[fin_slot]   <= 1'b1;
        slot_rs[fin_slot]        <= fin_push_rs;
      end
      if (fin_mres) begin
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
      if (solve_valid) begin
        slot_solved[solve_slot] <= 1'b1;
        if (solve_singular) slot_singular[solve_slot] <= 1'b1;
      end
      if (done_valid) begin
        slot_mgo[done_slot]   <= slot_mig[done_slot];
        slot_bdone[done_slot] <= 1'b1;
        if (done_corrupt) slot_corrupt[done_slot] <= 1'b1;
        if (done_err) slot_dma[done_slot] <= 1'b1;
      end
      if (gend_valid) begin
        slot_gend[gend_slot] <= 1'b1;
        if (gend_status == EN_ST_DMA_ERROR) slot_dma[gend_slot] <= 1'b1;
        if (gend_status == EN_ST_DATA_CORRUPT) slot_corrupt[gend_slot] <= 1'b1;
      end
    end
  end

  // fields
  always @(posedge clk) begin
    if (open_valid) begin
      slot_job[free_slot]     <= open_job;
      slot_sgl[free_slot]     <= open_sgl;
      slot_sglcnt[free_slot]  <= open_sglcnt;
      slot_named[free_slot]   <= open_erase;
      slot_aux[free_slot]     <= open_aux;
      slot_auxlen[free_slot]  <= open_auxlen;
      slot_version[free_slot] <= 8'd0;
      slot_erase[free_slot]   <= 20'd0;
      slot_surv[free_slot]    <= 20'd0;
      slot_fail[free_slot]    <= 20'd0;
      slot_count[free_slot]   <= 32'd0;
    end
    if (rec_beat_valid) begin
      case (rec_beat_index)
        3'd0: begin
          slot_version[rec_slot] <= rec_beat_data[EN_REC_VERSION+:8];
          slot_profile[rec_slot] <= rec_beat_data[EN_REC_PROFILE+:8];
          slot_policy[rec_slot]  <= rec_beat_data[EN_REC_POLICY+:8];
          slot_ctime[rec_slot]   <= rec_beat_data[EN_REC_CTIME+:64];
          slot_k[rec_slot]       <= rec_beat_data[EN_REC_K+:8];
          slot_m[rec_slot]       <= rec_beat_data[EN_REC_M+:8];
          slot_l[rec_slot]       <= rec_beat_data[EN_REC_L+:8];
          slot_tier[rec_slot]    <= rec_beat_data[EN_REC_TIER+:8];
          slot_pool[rec_slot]    <= rec_beat_data[EN_REC_POOL+:8];
          slot_unit[rec_slot]    <= rec_beat_data[EN_REC_UNIT+:8];
          slot_len[rec_slot]     <= rec_beat_data[EN_REC_LEN+:64];
          slot_clen[rec_slot]    <= rec_beat_data[EN_REC_CLEN+:64];
          slot_format[rec_slot]  <= rec_beat_data[EN_REC_FORMAT];
        end
        3'd1: begin
          for (i = 0; i < 8; i = i + 1) begin
            slot_handle[shard_index(rec_slot, i[4:0])] <= rec_beat_data[i*64+:64];
          end
        end
        3'd2: begin
          for (i = 0; i < 8; i = i + 1) begin
            slot_handle[shard_index(rec_slot, 5'd8+i[4:0])] <= rec_beat_data[i*64+:64];
          end
        end
        3'd3: begin
          for (i = 0; i < 4; i = i + 1) begin
            slot_handle[shard_index(rec_slot, 5'd16+i[4:0])] <= rec_beat_data[i*64+:64];
          end
          for (i = 0; i < 8; i = i + 1) begin
            slot_crc[shard_index(rec_slot, i[4:0])] <= rec_beat_data[256+i*32+:32];
          end
        end
        default: begin
          for (i = 0; i < 12; i = i + 1) begin
            slot_crc[shard_index(rec_slot, 5'd8+i[4:0])] <= rec_beat_data[i*32+:32];
          end
        end
      endcase
    end
    if (fin_eval) begin
      slot_erase[fin_slot] <= fin_eval_erase;
      slot_fail[fin_slot]  <= fin_eval_fail;
      slot_surv[fin_slot]  <= fin_eval_surv;
    end
    if (done_valid) slot_count[done_slot] <= done_count;
    if (mdone_valid) slot_nclen[mdone_slot] <= mdone_clen;
    if (mask_valid) slot_fail[mask_slot] <= mask_fail;
    if (fin_mres) begin
      slot_mstatus[fin_slot]  <= mres_status;
      slot_ntier[fin_slot]    <= mres_tier;
      slot_nprofile[fin_slot] <= mres_profile;
      slot_nunit[fin_slot]    <= mres_unit;
      slot_npool[fin_slot]    <= mres_pool;
      slot_nk[fin_slot]       <= mres_k;
      slot_nm[fin_slot]       <= mres_m;
    end
  end

  // until its record names the profile, a job counts as using every profile, so no coefficient
  // write can slip in between the intake and the record check
  always @(*) begin
    gprof_busy = slot_unknown != {SLOTS{1'b0}} ? 8'hFF : 8'd0;
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (slot_busy[i]) gprof_busy[slot_profile[i][2:0]] = 1'b1;
    end
  end

  // lookups
  assign ver_hdl_addr  = slot_handle[ver_hdl_index];
  assign ver_hdl_crc   = slot_crc[ver_hdl_index];
  assign ver_chk_crc   = slot_crc[ver_chk_index];
  assign pha_hdl_addr  = slot_handle[pha_hdl_index];
  assign pha_crc_value = slot_crc[pha_crc_index];
  assign phb_hdl_addr  = slot_handle[phb_hdl_index];
  assign phb_crc_value = slot_crc[phb_crc_index];

  // flag and field views
  assign tab_used      = slot_used;
  assign tab_ready     = slot_ready;
  assign tab_busy      = slot_busy;
  assign tab_scrub     = slot_scrub;
  assign tab_invalid   = slot_invalid;
  assign tab_dma       = slot_dma;
  assign tab_unrec     = slot_unrec;
  assign tab_corrupt   = slot_corrupt;
  assign tab_rs        = slot_rs;
  assign tab_solved    = slot_solved;
  assign tab_singular  = slot_singular;
  assign tab_decoded   = slot_decoded;
  assign tab_gend      = slot_gend;
  assign tab_bdone     = slot_bdone;
  assign tab_mask_wait = slot_mask_wait;
  assign tab_rec_ok    = slot_rec_ok;
  assign tab_mig       = slot_mig;
  assign tab_rel       = slot_rel;
  assign tab_refused   = slot_refused;
  assign tab_mgo       = slot_mgo;
  assign tab_mdone     = slot_mdone;
  assign tab_mdone_ok  = slot_mdone_ok;

  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_view
      assign tab_policy[s*8+:8]     = slot_policy[s];
      assign tab_ctime[s*64+:64]    = slot_ctime[s];
      assign tab_mstatus[s*8+:8]    = slot_mstatus[s];
      assign tab_ntier[s*2+:2]      = slot_ntier[s];
      assign tab_nprofile[s*3+:3]   = slot_nprofile[s];
      assign tab_nunit[s*2+:2]      = slot_nunit[s];
      assign tab_npool[s*4+:4]      = slot_npool[s];
      assign tab_nk[s*5+:5]         = slot_nk[s];
      assign tab_nm[s*3+:3]         = slot_nm[s];
      assign tab_nclen[s*32+:32]    = slot_nclen[s];
      assign tab_job[s*4+:4]        = slot_job[s];
      assign tab_sgl[s*64+:64]      = slot_sgl[s];
      assign tab_sglcnt[s*16+:16]   = slot_sglcnt[s];
      assign tab_named[s*20+:20]    = slot_named[s];
      assign tab_aux[s*64+:64]      = slot_aux[s];
      assign tab_auxlen[s*32+:32]   = slot_auxlen[s];
      assign tab_version[s*8+:8]    = slot_version[s];
      assign tab_profile[s*8+:8]    = slot_profile[s];
      assign tab_k[s*8+:8]          = slot_k[s];
      assign tab_m[s*8+:8]          = slot_m[s];
      assign tab_l[s*8+:8]          = slot_l[s];
      assign tab_tier[s*8+:8]       = slot_tier[s];
      assign tab_pool[s*8+:8]       = slot_pool[s];
      assign tab_unit[s*8+:8]       = slot_unit[s];
      assign tab_format[s]          = slot_format[s];
      assign tab_len[s*64+:64]      = slot_len[s];
      assign tab_clen[s*64+:64]     = slot_clen[s];
      assign tab_erase[s*20+:20]    = slot_erase[s];
      assign tab_surv[s*20+:20]     = slot_surv[s];
      assign tab_fail[s*20+:20]     = slot_fail[s];
      assign tab_count[s*32+:32]    = slot_count[s];
    end
  endgenerate

endmodule
