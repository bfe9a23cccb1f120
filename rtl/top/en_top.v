module en_top (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [ 15:0] s_axil_awaddr,
    input  wire [  2:0] s_axil_awprot,
    input  wire         s_axil_awvalid,
    output wire         s_axil_awready,
    input  wire [ 31:0] s_axil_wdata,
    input  wire [  3:0] s_axil_wstrb,
    input  wire         s_axil_wvalid,
    output wire         s_axil_wready,
    output wire [  1:0] s_axil_bresp,
    output wire         s_axil_bvalid,
    input  wire         s_axil_bready,
    input  wire [ 15:0] s_axil_araddr,
    input  wire [  2:0] s_axil_arprot,
    input  wire         s_axil_arvalid,
    output wire         s_axil_arready,
    output wire [ 31:0] s_axil_rdata,
    output wire [  1:0] s_axil_rresp,
    output wire         s_axil_rvalid,
    input  wire         s_axil_rready,
    output wire [  3:0] m_axi_awid,
    output wire [ 63:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire         m_axi_awlock,
    output wire [  3:0] m_axi_awcache,
    output wire [  2:0] m_axi_awprot,
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [511:0] m_axi_wdata,
    output wire [ 63:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    input  wire [  3:0] m_axi_bid,
    input  wire [  1:0] m_axi_bresp,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    output wire [  3:0] m_axi_arid,
    output wire [ 63:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    output wire         m_axi_arlock,
    output wire [  3:0] m_axi_arcache,
    output wire [  2:0] m_axi_arprot,
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    input  wire [  3:0] m_axi_rid,
    input  wire [511:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready
);

  // verilator lint_off UNUSEDPARAM
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer HOST_CREDITS = 4;
  localparam integer TIER_CREDITS = 4;
  localparam integer SRC_CREDITS = 32;
  localparam integer CREDIT_W = 8;
  // the verify pass takes every beat as it comes, the decode phases hold 128 beats each
  localparam integer GREC_CREDITS = 8;
  localparam integer GVER_CREDITS = 160;
  localparam integer GPHA_CREDITS = 128;
  localparam integer GPHB_CREDITS = 128;
  localparam [EN_RD_CLIENTS_ALL*CREDIT_W-1:0] RD_CREDITS = {
    GPHB_CREDITS[CREDIT_W-1:0],
    GPHA_CREDITS[CREDIT_W-1:0],
    GVER_CREDITS[CREDIT_W-1:0],
    GREC_CREDITS[CREDIT_W-1:0],
    SRC_CREDITS[CREDIT_W-1:0],
    SRC_CREDITS[CREDIT_W-1:0],
    SRC_CREDITS[CREDIT_W-1:0],
    SRC_CREDITS[CREDIT_W-1:0],
    TIER_CREDITS[CREDIT_W-1:0],
    HOST_CREDITS[CREDIT_W-1:0]
  };
  localparam [EN_RD_CLIENTS_ALL*EN_AXI_IDW-1:0] RD_IDS = {
    EN_ID_GPHB,
    EN_ID_GPHA,
    EN_ID_GVER,
    EN_ID_GREC,
    EN_ID_SRC0 + 4'd3,
    EN_ID_SRC0 + 4'd2,
    EN_ID_SRC0 + 4'd1,
    EN_ID_SRC0,
    EN_ID_TIER,
    EN_ID_HOST
  };
  localparam [EN_WR_CLIENTS_ALL*EN_AXI_IDW-1:0] WR_IDS = {
    EN_ID_GRPT, EN_ID_GDST, EN_ID_PARITY, EN_ID_SHARD, EN_ID_HOST
  };

  // reset
  wire                             rst_sync_n;

  // register forwarding
  wire                             treg_valid;
  wire                             treg_write;
  wire [                     15:0] treg_addr;
  wire [                     31:0] treg_wdata;
  wire                             treg_done;
  wire [                     31:0] treg_rdata;
  wire                             treg_err;
  wire                             creg_valid;
  wire                             creg_write;
  wire [                     15:0] creg_addr;
  wire [                     31:0] creg_wdata;
  wire                             creg_done;
  wire [                     31:0] creg_rdata;
  wire                             creg_err;

  // job control
  wire                             job_start_valid;
  wire [                      3:0] job_start_job;
  wire [                     15:0] job_busy;
  wire [                     15:0] job_err;
  wire                             split_short_valid;
  wire [                      3:0] split_short_job;
  wire                             adm_valid;
  wire                             adm_ready;
  wire [                      3:0] adm_job;
  wire [                      5:0] adm_queue;
  wire [                     31:0] adm_len;
  wire [                     63:0] adm_ctime;
  wire [                      5:0] adm_policy;
  wire [                     63:0] adm_sgl;
  wire [                     15:0] adm_sglcnt;
  wire [                     63:0] adm_rec;
  wire                             tcpl_valid;
  wire                             tcpl_ready;
  wire [                      3:0] tcpl_job;
  wire [                      7:0] tcpl_status;
  wire                             scpl_valid;
  wire                             scpl_ready;
  wire [                      3:0] scpl_job;
  wire [                      1:0] scpl_tier;
  wire [                      2:0] scpl_profile;
  wire [                      1:0] scpl_unit;
  wire [                      3:0] scpl_pool;
  wire [                      4:0] scpl_k;
  wire [                      2:0] scpl_m;
  wire [                     31:0] scpl_clen;
  wire                             jrel_valid;
  wire [                      3:0] jrel_job;
  wire                             jrel_abort;

  // plans
  wire                             splan_valid;
  wire                             splan_ready;
  wire [                      3:0] splan_job;
  wire [                     31:0] splan_len;
  wire [                     63:0] splan_sgl;
  wire [                     15:0] splan_sglcnt;
  wire                             wplan_valid;
  wire                             wplan_ready;
  wire [                      3:0] wplan_job;
  wire [                      4:0] wplan_k;
  wire [                      2:0] wplan_m;
  wire [                      2:0] wplan_l;
  wire [                      2:0] wplan_profile;
  wire [                      1:0] wplan_unit;
  wire [                      3:0] wplan_pool;
  wire [                      1:0] wplan_tier;
  wire [                      5:0] wplan_policy;
  wire [                     31:0] wplan_len;
  wire [                     63:0] wplan_ctime;
  wire [                     63:0] wplan_rec;
  wire                             wplan_fmt;

  // plans from the archive coder to en_stripe
  wire                             hplan_valid;
  wire                             hplan_ready;
  wire [                      3:0] hplan_job;
  wire [                      4:0] hplan_k;
  wire [                      2:0] hplan_m;
  wire [                      2:0] hplan_l;
  wire [                      2:0] hplan_profile;
  wire [                      1:0] hplan_unit;
  wire [                      3:0] hplan_pool;
  wire [                      1:0] hplan_tier;
  wire [                      5:0] hplan_policy;
  wire [                     31:0] hplan_len;
  wire [                     63:0] hplan_ctime;
  wire [                     63:0] hplan_rec;
  wire                             hplan_mig;
  wire                             hplan_fmt;
  wire                             whdl_valid;
  wire                             whdl_ready;
  wire [                     63:0] whdl_handle;
  wire                             whdl_last;
  wire [                      7:0] prof_busy;
  wire [                      7:0] tier_prof_busy;
  wire [                      7:0] gprof_busy;
  wire [                      7:0] hprof_busy;
  wire [                     39:0] prof_cfg_k;
  wire [                     23:0] prof_cfg_m;
  wire [                     23:0] prof_cfg_l;
  wire [                      7:0] prof_cfg_valid;
  wire [                    511:0] prof_support;

  // dma read clients
  wire [    EN_RD_CLIENTS_ALL-1:0] rd_cmd_valid;
  wire [    EN_RD_CLIENTS_ALL-1:0] rd_cmd_ready;
  wire [ EN_RD_CLIENTS_ALL*64-1:0] rd_cmd_addr;
  wire [ EN_RD_CLIENTS_ALL*24-1:0] rd_cmd_len;
  wire [  EN_RD_CLIENTS_ALL*4-1:0] rd_cmd_job;
  wire [    EN_RD_CLIENTS_ALL-1:0] rd_cmd_tagged;
  wire [    EN_RD_CLIENTS_ALL-1:0] rd_cmd_eop;
  wire [    EN_RD_CLIENTS_ALL-1:0] rd_dat_valid;
  wire [EN_RD_CLIENTS_ALL*512-1:0] rd_dat_data;
  wire [  EN_RD_CLIENTS_ALL*7-1:0] rd_dat_bytes;
  wire [    EN_RD_CLIENTS_ALL-1:0] rd_dat_eop;
  wire [    EN_RD_CLIENTS_ALL-1:0] rd_dat_err;
  wire [    EN_RD_CLIENTS_ALL-1:0] rd_credit;

  // dma write clients
  wire [    EN_WR_CLIENTS_ALL-1:0] wr_cmd_valid;
  wire [    EN_WR_CLIENTS_ALL-1:0] wr_cmd_ready;
  wire [ EN_WR_CLIENTS_ALL*64-1:0] wr_cmd_addr;
  wire [ EN_WR_CLIENTS_ALL*13-1:0] wr_cmd_len;
  wire [  EN_WR_CLIENTS_ALL*4-1:0] wr_cmd_job;
  wire [    EN_WR_CLIENTS_ALL-1:0] wr_cmd_tagged;
  wire [    EN_WR_CLIENTS_ALL-1:0] wr_dat_valid;
  wire [    EN_WR_CLIENTS_ALL-1:0] wr_dat_ready;
  wire [EN_WR_CLIENTS_ALL*256-1:0] wr_dat_data;
  wire [    EN_WR_CLIENTS_ALL-1:0] wr_dat_last;
  wire [    EN_WR_CLIENTS_ALL-1:0] wr_done_valid;
  wire [    EN_WR_CLIENTS_ALL-1:0] wr_done_err;

  // sgl walker, source and destination lists
  wire [         EN_SGL_PORTS-1:0] sgl_cmd_valid;
  wire [         EN_SGL_PORTS-1:0] sgl_cmd_ready;
  wire [      EN_SGL_PORTS*64-1:0] sgl_cmd_addr;
  wire [      EN_SGL_PORTS*16-1:0] sgl_cmd_cnt;
  wire [       EN_SGL_PORTS*4-1:0] sgl_cmd_job;
  wire [         EN_SGL_PORTS-1:0] sgl_seg_valid;
  wire [         EN_SGL_PORTS-1:0] sgl_seg_ready;
  wire [      EN_SGL_PORTS*64-1:0] sgl_seg_addr;
  wire [      EN_SGL_PORTS*32-1:0] sgl_seg_len;
  wire [         EN_SGL_PORTS-1:0] sgl_seg_last;
  wire [         EN_SGL_PORTS-1:0] sgl_seg_err;

  // compressor path
  wire [           EN_ENGINES-1:0] blk_valid;
  wire [           EN_ENGINES-1:0] blk_ready;
  wire [         EN_ENGINES*4-1:0] blk_job;
  wire [         EN_ENGINES*3-1:0] blk_tag;
  wire [        EN_ENGINES*17-1:0] blk_len;
  wire                             disp_valid;
  wire                             disp_ready;
  wire [                      1:0] disp_eng;
  wire [                      3:0] disp_job;
  wire [                      2:0] disp_tag;
  wire                             disp_last;
  wire                             taken;
  wire [           EN_ENGINES-1:0] binfo_valid;
  wire [           EN_ENGINES-1:0] binfo_ready;
  wire [         EN_ENGINES*4-1:0] binfo_job;
  wire [         EN_ENGINES*3-1:0] binfo_tag;
  wire [        EN_ENGINES*17-1:0] binfo_slen;
  wire [           EN_ENGINES-1:0] binfo_raw;
  wire [        EN_ENGINES*32-1:0] binfo_crc;
  wire [           EN_ENGINES-1:0] bdat_valid;
  wire [           EN_ENGINES-1:0] bdat_ready;
  wire [       EN_ENGINES*256-1:0] bdat_data;
  wire [           EN_ENGINES-1:0] bdat_last;
  // verilator lint_off UNUSEDSIGNAL
  // an invariant flag, asserted in the merge checker
  wire                             merge_order_err;
  // verilator lint_on UNUSEDSIGNAL

  // coded objects to en_stripe
  wire                             sobj_valid;
  wire                             sobj_ready;
  wire [                    255:0] sobj_data;
  wire [                      5:0] sobj_bytes;
  wire                             sobj_last;
  wire [                      3:0] sobj_job;
  wire [                     31:0] sobj_clen;
  wire                             smobj_valid;
  wire                             smobj_ready;
  wire [                    255:0] smobj_data;
  wire [                      5:0] smobj_bytes;
  wire                             smobj_last;
  wire [                      3:0] smobj_job;
  wire [                     31:0] smobj_clen;
  // activity of the archive coders, read in ARC_BUSY
  wire [                      3:0] hfc_busy;
  wire [                      2:0] hfd_busy;

  // object stream
  wire                             obj_valid;
  wire                             obj_ready;
  wire [                    255:0] obj_data;
  wire [                      5:0] obj_bytes;
  wire                             obj_last;
  wire [                      3:0] obj_job;
  wire [                     31:0] obj_clen;

  // encoder
  wire                             enc_dat_valid;
  wire                             enc_dat_ready;
  wire [                    255:0] enc_dat_data;
  wire [                      3:0] enc_dat_col;
  wire [                      8:0] enc_dat_word;
  wire [                      2:0] enc_dat_profile;
  wire [                      2:0] enc_dat_m;
  wire                             enc_dat_last;
  wire [                      9:0] enc_dat_words;
  wire                             enc_par_valid;
  wire                             enc_par_ready;
  wire [                    255:0] enc_par_data;
  wire [                      1:0] enc_par_row;
  wire                             enc_par_last;
  wire                             enc_borrow;
  wire                             dec_busy;

  // read path
  wire                             gadm_valid;
  wire                             gadm_ready;
  wire [                      3:0] gadm_job;
  wire [                      5:0] gadm_queue;
  wire [                      7:0] gadm_op;
  wire [                     63:0] gadm_rec;
  wire [                     63:0] gadm_sgl;
  wire [                     15:0] gadm_sglcnt;
  wire [                     19:0] gadm_erase;
  wire [                     63:0] gadm_aux;
  wire [                     31:0] gadm_auxlen;
  wire                             gcpl_valid;
  wire                             gcpl_ready;
  wire [                      3:0] gcpl_job;
  wire [                      7:0] gcpl_status;
  wire [                      1:0] gcpl_tier;
  wire [                      2:0] gcpl_profile;
  wire [                      1:0] gcpl_unit;
  wire [                      3:0] gcpl_pool;
  wire [                     31:0] gcpl_clen;
  wire [                     31:0] gcpl_len;
  wire [                     63:0] gcpl_result;
  wire                             gcpl_rel;

  // rebuild and check
  wire                             dec_cmd_valid;
  wire                             dec_cmd_check;
  wire [                      2:0] dec_cmd_profile;
  wire [                     15:0] dec_cmd_erase;
  wire [                     19:0] dec_cmd_surv;
  wire                             dec_dat_valid;
  wire [                    255:0] dec_dat_data;
  wire [                      4:0] dec_dat_col;
  wire [                      8:0] dec_dat_word;
  wire                             dec_dat_last;
  wire [                      9:0] dec_dat_words;
  wire                             dec_par_ready;
  wire                             dec_chk_ready;
  wire                             dec_cmd_ready;
  wire                             dec_dat_ready;
  wire                             dec_par_valid;
  wire [                    255:0] dec_par_data;
  wire [                      1:0] dec_par_row;
  wire                             dec_par_last;
  wire                             dec_chk_valid;
  wire [                      3:0] dec_chk_bad;
  wire                             dec_solve_valid;
  wire                             dec_singular;
  wire                             enc_busy;

  // migrate
  wire                             madm_valid;
  wire [                      3:0] madm_job;
  wire [                      5:0] madm_policy;
  wire [                     31:0] madm_len;
  wire [                     63:0] madm_ctime;
  wire [                     31:0] madm_clen;
  wire [                      1:0] madm_tier;
  wire                             madm_fmt;
  wire [                     63:0] madm_rec;
  wire                             mres_ready;
  wire                             mobj_valid;
  wire [                    255:0] mobj_data;
  wire [                      5:0] mobj_bytes;
  wire                             mobj_last;
  wire [                      3:0] mobj_job;
  wire [                     31:0] mobj_clen;
  wire                             madm_ready;
  wire                             mres_valid;
  wire [                      3:0] mres_job;
  wire [                      7:0] mres_status;
  wire [                      1:0] mres_tier;
  wire [                      2:0] mres_profile;
  wire [                      1:0] mres_unit;
  wire [                      3:0] mres_pool;
  wire [                      4:0] mres_k;
  wire [                      2:0] mres_m;
  wire                             mres_fmt;
  wire                             mobj_ready;
  wire                             wplan_mig;
  wire                             mgo_valid;
  wire                             mgo_ready;
  wire [                      3:0] mgo_job;
  wire                             mgo_ok;
  wire                             mdone_valid;
  wire                             mdone_ready;
  wire [                      3:0] mdone_job;
  wire                             mdone_ok;
  wire [                     31:0] mdone_clen;
  wire                             mig_busy;
  wire                             stripe_enc_busy;

  // decompressors
  wire [                      1:0] lblk_ready;
  wire [                      1:0] ldin_ready;
  wire [                      1:0] ldout_valid;
  wire [                    511:0] ldout_data;
  wire [                     11:0] ldout_bytes;
  wire [                      1:0] ldout_last;
  wire [                      5:0] ldout_err;
  wire [                      1:0] lblk_valid;
  wire [                     33:0] lblk_clen;
  wire [                     33:0] lblk_ulen;
  wire [                      1:0] ldin_valid;
  wire [                    511:0] ldin_data;
  wire [                     11:0] ldin_bytes;
  wire [                      1:0] ldin_last;
  wire [                      1:0] ldout_ready;

  assign prof_busy = tier_prof_busy | gprof_busy | hprof_busy;

  // a migrate keeps the encoder role in progress from start to end
  assign enc_busy  = stripe_enc_busy | mig_busy;


  en_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_sync_n)
  );

  en_host #(
      .CREDITS(HOST_CREDITS)
  ) u_host (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awprot  (s_axil_awprot),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_arprot  (s_axil_arprot),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .treg_valid     (treg_valid),
      .treg_write     (treg_write),
      .treg_addr      (treg_addr),
      .treg_wdata     (treg_wdata),
      .treg_done      (treg_done),
      .treg_rdata     (treg_rdata),
      .treg_err       (treg_err),
      .creg_valid     (creg_valid),
      .creg_write     (creg_write),
      .creg_addr      (creg_addr),
      .creg_wdata     (creg_wdata),
      .creg_done      (creg_done),
      .creg_rdata     (creg_rdata),
      .creg_err       (creg_err),
      .job_start_valid(job_start_valid),
      .job_start_job  (job_start_job),
      .rd_cmd_valid   (rd_cmd_valid[EN_RC_HOST]),
      .rd_cmd_ready   (rd_cmd_ready[EN_RC_HOST]),
      .rd_cmd_addr    (rd_cmd_addr[EN_RC_HOST*64+:64]),
      .rd_cmd_len     (rd_cmd_len[EN_RC_HOST*24+:24]),
      .rd_cmd_job     (rd_cmd_job[EN_RC_HOST*4+:4]),
      .rd_cmd_tagged  (rd_cmd_tagged[EN_RC_HOST]),
      .rd_cmd_eop     (rd_cmd_eop[EN_RC_HOST]),
      .rd_dat_valid   (rd_dat_valid[EN_RC_HOST]),
      .rd_dat_data    (rd_dat_data[EN_RC_HOST*512+:512]),
      .rd_dat_bytes   (rd_dat_bytes[EN_RC_HOST*7+:7]),
      .rd_dat_eop     (rd_dat_eop[EN_RC_HOST]),
      .rd_dat_err     (rd_dat_err[EN_RC_HOST]),
      .rd_credit      (rd_credit[EN_RC_HOST]),
      .adm_valid      (adm_valid),
      .adm_ready      (adm_ready),
      .adm_job        (adm_job),
      .adm_queue      (adm_queue),
      .adm_len        (adm_len),
      .adm_ctime      (adm_ctime),
      .adm_policy     (adm_policy),
      .adm_sgl        (adm_sgl),
      .adm_sglcnt     (adm_sglcnt),
      .adm_rec        (adm_rec),
      .tcpl_valid     (tcpl_valid),
      .tcpl_ready     (tcpl_ready),
      .tcpl_job       (tcpl_job),
      .tcpl_status    (tcpl_status),
      .scpl_valid     (scpl_valid),
      .scpl_ready     (scpl_ready),
      .scpl_job       (scpl_job),
      .scpl_tier      (scpl_tier),
      .scpl_profile   (scpl_profile),
      .scpl_unit      (scpl_unit),
      .scpl_pool      (scpl_pool),
      .scpl_k         (scpl_k),
      .scpl_m         (scpl_m),
      .scpl_clen      (scpl_clen),
      .gadm_valid     (gadm_valid),
      .gadm_ready     (gadm_ready),
      .gadm_job       (gadm_job),
      .gadm_queue     (gadm_queue),
      .gadm_op        (gadm_op),
      .gadm_rec       (gadm_rec),
      .gadm_sgl       (gadm_sgl),
      .gadm_sglcnt    (gadm_sglcnt),
      .gadm_erase     (gadm_erase),
      .gadm_aux       (gadm_aux),
      .gadm_auxlen    (gadm_auxlen),
      .hprof_busy     (hprof_busy),
      .gcpl_valid     (gcpl_valid),
      .gcpl_ready     (gcpl_ready),
      .gcpl_job       (gcpl_job),
      .gcpl_status    (gcpl_status),
      .gcpl_tier      (gcpl_tier),
      .gcpl_profile   (gcpl_profile),
      .gcpl_unit      (gcpl_unit),
      .gcpl_pool      (gcpl_pool),
      .gcpl_clen      (gcpl_clen),
      .gcpl_len       (gcpl_len),
      .gcpl_result    (gcpl_result),
      .gcpl_rel       (gcpl_rel),
      .job_busy       (job_busy),
      .job_err        (job_err),
      .hfc_busy       (hfc_busy),
      .hfd_busy       (hfd_busy),
      .jrel_valid     (jrel_valid),
      .jrel_job       (jrel_job),
      .jrel_abort     (jrel_abort),
      .wr_cmd_valid   (wr_cmd_valid[EN_WC_HOST]),
      .wr_cmd_ready   (wr_cmd_ready[EN_WC_HOST]),
      .wr_cmd_addr    (wr_cmd_addr[EN_WC_HOST*64+:64]),
      .wr_cmd_len     (wr_cmd_len[EN_WC_HOST*13+:13]),
      .wr_cmd_job     (wr_cmd_job[EN_WC_HOST*4+:4]),
      .wr_cmd_tagged  (wr_cmd_tagged[EN_WC_HOST]),
      .wr_dat_valid   (wr_dat_valid[EN_WC_HOST]),
      .wr_dat_ready   (wr_dat_ready[EN_WC_HOST]),
      .wr_dat_data    (wr_dat_data[EN_WC_HOST*256+:256]),
      .wr_dat_last    (wr_dat_last[EN_WC_HOST]),
      .wr_done_valid  (wr_done_valid[EN_WC_HOST]),
      .wr_done_err    (wr_done_err[EN_WC_HOST])
  );

  en_tier #(
      .BEATS(TIER_CREDITS)
  ) u_tier (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .treg_valid    (treg_valid),
      .treg_write    (treg_write),
      .treg_addr     (treg_addr),
      .treg_wdata    (treg_wdata),
      .treg_done     (treg_done),
      .treg_rdata    (treg_rdata),
      .treg_err      (treg_err),
      .adm_valid     (adm_valid),
      .adm_ready     (adm_ready),
      .adm_job       (adm_job),
      .adm_queue     (adm_queue),
      .adm_len       (adm_len),
      .adm_ctime     (adm_ctime),
      .adm_policy    (adm_policy),
      .adm_sgl       (adm_sgl),
      .adm_sglcnt    (adm_sglcnt),
      .adm_rec       (adm_rec),
      .tcpl_valid    (tcpl_valid),
      .tcpl_ready    (tcpl_ready),
      .tcpl_job      (tcpl_job),
      .tcpl_status   (tcpl_status),
      .splan_valid   (splan_valid),
      .splan_ready   (splan_ready),
      .splan_job     (splan_job),
      .splan_len     (splan_len),
      .splan_sgl     (splan_sgl),
      .splan_sglcnt  (splan_sglcnt),
      .wplan_valid   (wplan_valid),
      .wplan_ready   (wplan_ready),
      .wplan_job     (wplan_job),
      .wplan_k       (wplan_k),
      .wplan_m       (wplan_m),
      .wplan_l       (wplan_l),
      .wplan_profile (wplan_profile),
      .wplan_unit    (wplan_unit),
      .wplan_pool    (wplan_pool),
      .wplan_tier    (wplan_tier),
      .wplan_policy  (wplan_policy),
      .wplan_len     (wplan_len),
      .wplan_ctime   (wplan_ctime),
      .wplan_rec     (wplan_rec),
      .wplan_mig     (wplan_mig),
      .wplan_fmt     (wplan_fmt),
      .whdl_valid    (whdl_valid),
      .whdl_ready    (whdl_ready),
      .whdl_handle   (whdl_handle),
      .whdl_last     (whdl_last),
      .jrel_valid    (jrel_valid),
      .jrel_job      (jrel_job),
      .jrel_abort    (jrel_abort),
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
      .mres_job      (mres_job),
      .mres_status   (mres_status),
      .mres_tier     (mres_tier),
      .mres_profile  (mres_profile),
      .mres_unit     (mres_unit),
      .mres_pool     (mres_pool),
      .mres_k        (mres_k),
      .mres_m        (mres_m),
      .mres_fmt      (mres_fmt),
      .prof_busy     (tier_prof_busy),
      .prof_cfg_k    (prof_cfg_k),
      .prof_cfg_m    (prof_cfg_m),
      .prof_cfg_l    (prof_cfg_l),
      .prof_cfg_valid(prof_cfg_valid),
      .rd_cmd_valid  (rd_cmd_valid[EN_RC_TIER]),
      .rd_cmd_ready  (rd_cmd_ready[EN_RC_TIER]),
      .rd_cmd_addr   (rd_cmd_addr[EN_RC_TIER*64+:64]),
      .rd_cmd_len    (rd_cmd_len[EN_RC_TIER*24+:24]),
      .rd_cmd_job    (rd_cmd_job[EN_RC_TIER*4+:4]),
      .rd_cmd_tagged (rd_cmd_tagged[EN_RC_TIER]),
      .rd_cmd_eop    (rd_cmd_eop[EN_RC_TIER]),
      .rd_dat_valid  (rd_dat_valid[EN_RC_TIER]),
      .rd_dat_data   (rd_dat_data[EN_RC_TIER*512+:512]),
      .rd_dat_bytes  (rd_dat_bytes[EN_RC_TIER*7+:7]),
      .rd_dat_eop    (rd_dat_eop[EN_RC_TIER]),
      .rd_dat_err    (rd_dat_err[EN_RC_TIER]),
      .rd_credit     (rd_credit[EN_RC_TIER])
  );

  en_split u_split (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .splan_valid      (splan_valid),
      .splan_ready      (splan_ready),
      .splan_job        (splan_job),
      .splan_len        (splan_len),
      .splan_sgl        (splan_sgl),
      .splan_sglcnt     (splan_sglcnt),
      .sgl_cmd_valid    (sgl_cmd_valid[EN_SP_SRC]),
      .sgl_cmd_ready    (sgl_cmd_ready[EN_SP_SRC]),
      .sgl_cmd_addr     (sgl_cmd_addr[EN_SP_SRC*64+:64]),
      .sgl_cmd_cnt      (sgl_cmd_cnt[EN_SP_SRC*16+:16]),
      .sgl_cmd_job      (sgl_cmd_job[EN_SP_SRC*4+:4]),
      .sgl_seg_valid    (sgl_seg_valid[EN_SP_SRC]),
      .sgl_seg_ready    (sgl_seg_ready[EN_SP_SRC]),
      .sgl_seg_addr     (sgl_seg_addr[EN_SP_SRC*64+:64]),
      .sgl_seg_len      (sgl_seg_len[EN_SP_SRC*32+:32]),
      .sgl_seg_last     (sgl_seg_last[EN_SP_SRC]),
      .sgl_seg_err      (sgl_seg_err[EN_SP_SRC]),
      .blk_valid        (blk_valid),
      .blk_ready        (blk_ready),
      .blk_job          (blk_job),
      .blk_tag          (blk_tag),
      .blk_len          (blk_len),
      .rd_cmd_valid     (rd_cmd_valid[EN_RC_SRC0+:EN_ENGINES]),
      .rd_cmd_ready     (rd_cmd_ready[EN_RC_SRC0+:EN_ENGINES]),
      .rd_cmd_addr      (rd_cmd_addr[EN_RC_SRC0*64+:EN_ENGINES*64]),
      .rd_cmd_len       (rd_cmd_len[EN_RC_SRC0*24+:EN_ENGINES*24]),
      .rd_cmd_job       (rd_cmd_job[EN_RC_SRC0*4+:EN_ENGINES*4]),
      .rd_cmd_tagged    (rd_cmd_tagged[EN_RC_SRC0+:EN_ENGINES]),
      .rd_cmd_eop       (rd_cmd_eop[EN_RC_SRC0+:EN_ENGINES]),
      .disp_valid       (disp_valid),
      .disp_ready       (disp_ready),
      .disp_eng         (disp_eng),
      .disp_job         (disp_job),
      .disp_tag         (disp_tag),
      .disp_last        (disp_last),
      .taken            (taken),
      .split_short_valid(split_short_valid),
      .split_short_job  (split_short_job)
  );

  genvar engine;
  generate
    for (engine = 0; engine < EN_ENGINES; engine = engine + 1) begin : g_lzc
      en_lzc #(
          .IN_BEATS(SRC_CREDITS)
      ) u_lzc (
          .clk        (clk),
          .rst_n      (rst_sync_n),
          .blk_valid  (blk_valid[engine]),
          .blk_ready  (blk_ready[engine]),
          .blk_job    (blk_job[engine*4+:4]),
          .blk_tag    (blk_tag[engine*3+:3]),
          .blk_len    (blk_len[engine*17+:17]),
          .src_valid  (rd_dat_valid[EN_RC_SRC0+engine]),
          .src_data   (rd_dat_data[(EN_RC_SRC0+engine)*512+:512]),
          .src_bytes  (rd_dat_bytes[(EN_RC_SRC0+engine)*7+:7]),
          .src_eop    (rd_dat_eop[EN_RC_SRC0+engine]),
          .src_err    (rd_dat_err[EN_RC_SRC0+engine]),
          .src_credit (rd_credit[EN_RC_SRC0+engine]),
          .binfo_valid(binfo_valid[engine]),
          .binfo_ready(binfo_ready[engine]),
          .binfo_job  (binfo_job[engine*4+:4]),
          .binfo_tag  (binfo_tag[engine*3+:3]),
          .binfo_slen (binfo_slen[engine*17+:17]),
          .binfo_raw  (binfo_raw[engine]),
          .binfo_crc  (binfo_crc[engine*32+:32]),
          .bdat_valid (bdat_valid[engine]),
          .bdat_ready (bdat_ready[engine]),
          .bdat_data  (bdat_data[engine*256+:256]),
          .bdat_last  (bdat_last[engine])
      );
    end
  endgenerate

  en_merge u_merge (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .disp_valid     (disp_valid),
      .disp_ready     (disp_ready),
      .disp_eng       (disp_eng),
      .disp_job       (disp_job),
      .disp_tag       (disp_tag),
      .disp_last      (disp_last),
      .taken          (taken),
      .binfo_valid    (binfo_valid),
      .binfo_ready    (binfo_ready),
      .binfo_job      (binfo_job),
      .binfo_tag      (binfo_tag),
      .binfo_slen     (binfo_slen),
      .binfo_raw      (binfo_raw),
      .binfo_crc      (binfo_crc),
      .bdat_valid     (bdat_valid),
      .bdat_ready     (bdat_ready),
      .bdat_data      (bdat_data),
      .bdat_last      (bdat_last),
      .obj_valid      (obj_valid),
      .obj_ready      (obj_ready),
      .obj_data       (obj_data),
      .obj_bytes      (obj_bytes),
      .obj_last       (obj_last),
      .obj_job        (obj_job),
      .obj_clen       (obj_clen),
      .merge_order_err(merge_order_err)
  );

  en_hfc u_hfc (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .pin_valid   (wplan_valid),
      .pin_ready   (wplan_ready),
      .pin_job     (wplan_job),
      .pin_k       (wplan_k),
      .pin_m       (wplan_m),
      .pin_l       (wplan_l),
      .pin_profile (wplan_profile),
      .pin_unit    (wplan_unit),
      .pin_pool    (wplan_pool),
      .pin_tier    (wplan_tier),
      .pin_policy  (wplan_policy),
      .pin_len     (wplan_len),
      .pin_ctime   (wplan_ctime),
      .pin_rec     (wplan_rec),
      .pin_mig     (wplan_mig),
      .pin_fmt     (wplan_fmt),
      .pout_valid  (hplan_valid),
      .pout_ready  (hplan_ready),
      .pout_job    (hplan_job),
      .pout_k      (hplan_k),
      .pout_m      (hplan_m),
      .pout_l      (hplan_l),
      .pout_profile(hplan_profile),
      .pout_unit   (hplan_unit),
      .pout_pool   (hplan_pool),
      .pout_tier   (hplan_tier),
      .pout_policy (hplan_policy),
      .pout_len    (hplan_len),
      .pout_ctime  (hplan_ctime),
      .pout_rec    (hplan_rec),
      .pout_mig    (hplan_mig),
      .pout_fmt    (hplan_fmt),
      .obj_valid   (obj_valid),
      .obj_ready   (obj_ready),
      .obj_data    (obj_data),
      .obj_bytes   (obj_bytes),
      .obj_last    (obj_last),
      .obj_job     (obj_job),
      .obj_clen    (obj_clen),
      .mobj_valid  (mobj_valid),
      .mobj_ready  (mobj_ready),
      .mobj_data   (mobj_data),
      .mobj_bytes  (mobj_bytes),
      .mobj_last   (mobj_last),
      .mobj_job    (mobj_job),
      .mobj_clen   (mobj_clen),
      .sobj_valid  (sobj_valid),
      .sobj_ready  (sobj_ready),
      .sobj_data   (sobj_data),
      .sobj_bytes  (sobj_bytes),
      .sobj_last   (sobj_last),
      .sobj_job    (sobj_job),
      .sobj_clen   (sobj_clen),
      .smobj_valid (smobj_valid),
      .smobj_ready (smobj_ready),
      .smobj_data  (smobj_data),
      .smobj_bytes (smobj_bytes),
      .smobj_last  (smobj_last),
      .smobj_job   (smobj_job),
      .smobj_clen  (smobj_clen),
      .busy        (hfc_busy)
  );

  en_stripe u_stripe (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .wplan_valid    (hplan_valid),
      .wplan_ready    (hplan_ready),
      .wplan_job      (hplan_job),
      .wplan_k        (hplan_k),
      .wplan_m        (hplan_m),
      .wplan_l        (hplan_l),
      .wplan_profile  (hplan_profile),
      .wplan_unit     (hplan_unit),
      .wplan_pool     (hplan_pool),
      .wplan_tier     (hplan_tier),
      .wplan_policy   (hplan_policy),
      .wplan_len      (hplan_len),
      .wplan_ctime    (hplan_ctime),
      .wplan_rec      (hplan_rec),
      .wplan_mig      (hplan_mig),
      .wplan_fmt      (hplan_fmt),
      .whdl_valid     (whdl_valid),
      .whdl_ready     (whdl_ready),
      .whdl_handle    (whdl_handle),
      .whdl_last      (whdl_last),
      .obj_valid      (sobj_valid),
      .obj_ready      (sobj_ready),
      .obj_data       (sobj_data),
      .obj_bytes      (sobj_bytes),
      .obj_last       (sobj_last),
      .obj_job        (sobj_job),
      .obj_clen       (sobj_clen),
      .mobj_valid     (smobj_valid),
      .mobj_ready     (smobj_ready),
      .mobj_data      (smobj_data),
      .mobj_bytes     (smobj_bytes),
      .mobj_last      (smobj_last),
      .mobj_job       (smobj_job),
      .mobj_clen      (smobj_clen),
      .wr1_cmd_valid  (wr_cmd_valid[EN_WC_SHARD]),
      .wr1_cmd_ready  (wr_cmd_ready[EN_WC_SHARD]),
      .wr1_cmd_addr   (wr_cmd_addr[EN_WC_SHARD*64+:64]),
      .wr1_cmd_len    (wr_cmd_len[EN_WC_SHARD*13+:13]),
      .wr1_cmd_job    (wr_cmd_job[EN_WC_SHARD*4+:4]),
      .wr1_cmd_tagged (wr_cmd_tagged[EN_WC_SHARD]),
      .wr1_dat_valid  (wr_dat_valid[EN_WC_SHARD]),
      .wr1_dat_ready  (wr_dat_ready[EN_WC_SHARD]),
      .wr1_dat_data   (wr_dat_data[EN_WC_SHARD*256+:256]),
      .wr1_dat_last   (wr_dat_last[EN_WC_SHARD]),
      .wr1_done_valid (wr_done_valid[EN_WC_SHARD]),
      .wr1_done_err   (wr_done_err[EN_WC_SHARD]),
      .wr2_cmd_valid  (wr_cmd_valid[EN_WC_PARITY]),
      .wr2_cmd_ready  (wr_cmd_ready[EN_WC_PARITY]),
      .wr2_cmd_addr   (wr_cmd_addr[EN_WC_PARITY*64+:64]),
      .wr2_cmd_len    (wr_cmd_len[EN_WC_PARITY*13+:13]),
      .wr2_cmd_job    (wr_cmd_job[EN_WC_PARITY*4+:4]),
      .wr2_cmd_tagged (wr_cmd_tagged[EN_WC_PARITY]),
      .wr2_dat_valid  (wr_dat_valid[EN_WC_PARITY]),
      .wr2_dat_ready  (wr_dat_ready[EN_WC_PARITY]),
      .wr2_dat_data   (wr_dat_data[EN_WC_PARITY*256+:256]),
      .wr2_dat_last   (wr_dat_last[EN_WC_PARITY]),
      .wr2_done_valid (wr_done_valid[EN_WC_PARITY]),
      .wr2_done_err   (wr_done_err[EN_WC_PARITY]),
      .enc_dat_valid  (enc_dat_valid),
      .enc_dat_ready  (enc_dat_ready),
      .enc_dat_data   (enc_dat_data),
      .enc_dat_col    (enc_dat_col),
      .enc_dat_word   (enc_dat_word),
      .enc_dat_profile(enc_dat_profile),
      .enc_dat_m      (enc_dat_m),
      .enc_dat_last   (enc_dat_last),
      .enc_dat_words  (enc_dat_words),
      .enc_par_valid  (enc_par_valid),
      .enc_par_ready  (enc_par_ready),
      .enc_par_data   (enc_par_data),
      .enc_par_row    (enc_par_row),
      .enc_par_last   (enc_par_last),
      .scpl_valid     (scpl_valid),
      .scpl_ready     (scpl_ready),
      .scpl_job       (scpl_job),
      .scpl_tier      (scpl_tier),
      .scpl_profile   (scpl_profile),
      .scpl_unit      (scpl_unit),
      .scpl_pool      (scpl_pool),
      .scpl_k         (scpl_k),
      .scpl_m         (scpl_m),
      .scpl_clen      (scpl_clen),
      .enc_busy       (stripe_enc_busy),
      .mgo_valid      (mgo_valid),
      .mgo_ready      (mgo_ready),
      .mgo_job        (mgo_job),
      .mgo_ok         (mgo_ok),
      .mdone_valid    (mdone_valid),
      .mdone_ready    (mdone_ready),
      .mdone_job      (mdone_job),
      .mdone_ok       (mdone_ok),
      .mdone_clen     (mdone_clen)
  );

  en_rs u_rs (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .creg_valid     (creg_valid),
      .creg_write     (creg_write),
      .creg_addr      (creg_addr),
      .creg_wdata     (creg_wdata),
      .creg_done      (creg_done),
      .creg_rdata     (creg_rdata),
      .creg_err       (creg_err),
      .prof_busy      (prof_busy),
      .prof_cfg_k     (prof_cfg_k),
      .prof_cfg_m     (prof_cfg_m),
      .prof_cfg_l     (prof_cfg_l),
      .prof_cfg_valid (prof_cfg_valid),
      .prof_support   (prof_support),
      .dec_busy       (dec_busy),
      .enc_busy       (enc_busy),
      .enc_borrow     (enc_borrow),
      .enc_dat_valid  (enc_dat_valid),
      .enc_dat_ready  (enc_dat_ready),
      .enc_dat_data   (enc_dat_data),
      .enc_dat_col    (enc_dat_col),
      .enc_dat_word   (enc_dat_word),
      .enc_dat_profile(enc_dat_profile),
      .enc_dat_m      (enc_dat_m),
      .enc_dat_last   (enc_dat_last),
      .enc_dat_words  (enc_dat_words),
      .enc_par_valid  (enc_par_valid),
      .enc_par_ready  (enc_par_ready),
      .enc_par_data   (enc_par_data),
      .enc_par_row    (enc_par_row),
      .enc_par_last   (enc_par_last),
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
      .dec_dat_words  (dec_dat_words),
      .dec_par_valid  (dec_par_valid),
      .dec_par_ready  (dec_par_ready),
      .dec_par_data   (dec_par_data),
      .dec_par_row    (dec_par_row),
      .dec_par_last   (dec_par_last),
      .dec_chk_valid  (dec_chk_valid),
      .dec_chk_ready  (dec_chk_ready),
      .dec_chk_bad    (dec_chk_bad),
      .dec_solve_valid(dec_solve_valid),
      .dec_singular   (dec_singular)
  );

  // decompressors
  genvar engine_index;
  generate
    for (
        engine_index = 0; engine_index < EN_LZD_ENGINES; engine_index = engine_index + 1
    ) begin : g_lzd
      en_lzd u_lzd (
          .clk        (clk),
          .rst_n      (rst_sync_n),
          .lblk_valid (lblk_valid[engine_index]),
          .lblk_ready (lblk_ready[engine_index]),
          .lblk_clen  (lblk_clen[engine_index*17+:17]),
          .lblk_ulen  (lblk_ulen[engine_index*17+:17]),
          .ldin_valid (ldin_valid[engine_index]),
          .ldin_ready (ldin_ready[engine_index]),
          .ldin_data  (ldin_data[engine_index*256+:256]),
          .ldin_bytes (ldin_bytes[engine_index*6+:6]),
          .ldin_last  (ldin_last[engine_index]),
          .ldout_valid(ldout_valid[engine_index]),
          .ldout_ready(ldout_ready[engine_index]),
          .ldout_data (ldout_data[engine_index*256+:256]),
          .ldout_bytes(ldout_bytes[engine_index*6+:6]),
          .ldout_last (ldout_last[engine_index]),
          .ldout_err  (ldout_err[engine_index*3+:3])
      );
    end
  endgenerate

  en_get u_get (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .gadm_valid     (gadm_valid),
      .gadm_ready     (gadm_ready),
      .gadm_job       (gadm_job),
      .gadm_queue     (gadm_queue),
      .gadm_op        (gadm_op),
      .gadm_rec       (gadm_rec),
      .gadm_sgl       (gadm_sgl),
      .gadm_sglcnt    (gadm_sglcnt),
      .gadm_erase     (gadm_erase),
      .gadm_aux       (gadm_aux),
      .gadm_auxlen    (gadm_auxlen),
      .gcpl_valid     (gcpl_valid),
      .gcpl_ready     (gcpl_ready),
      .gcpl_job       (gcpl_job),
      .gcpl_status    (gcpl_status),
      .gcpl_tier      (gcpl_tier),
      .gcpl_profile   (gcpl_profile),
      .gcpl_unit      (gcpl_unit),
      .gcpl_pool      (gcpl_pool),
      .gcpl_clen      (gcpl_clen),
      .gcpl_len       (gcpl_len),
      .gcpl_result    (gcpl_result),
      .gcpl_rel       (gcpl_rel),
      .gprof_busy     (gprof_busy),
      .prof_cfg_k     (prof_cfg_k),
      .prof_cfg_m     (prof_cfg_m),
      .prof_cfg_l     (prof_cfg_l),
      .prof_cfg_valid (prof_cfg_valid),
      .prof_support   (prof_support),
      .dec_busy       (dec_busy),
      .enc_borrow     (enc_borrow),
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
      .dec_dat_words  (dec_dat_words),
      .dec_par_valid  (dec_par_valid),
      .dec_par_ready  (dec_par_ready),
      .dec_par_data   (dec_par_data),
      .dec_par_row    (dec_par_row),
      .dec_par_last   (dec_par_last),
      .dec_chk_valid  (dec_chk_valid),
      .dec_chk_ready  (dec_chk_ready),
      .dec_chk_bad    (dec_chk_bad),
      .dec_solve_valid(dec_solve_valid),
      .dec_singular   (dec_singular),
      .madm_valid     (madm_valid),
      .madm_ready     (madm_ready),
      .madm_job       (madm_job),
      .madm_policy    (madm_policy),
      .madm_len       (madm_len),
      .madm_ctime     (madm_ctime),
      .madm_clen      (madm_clen),
      .madm_tier      (madm_tier),
      .madm_fmt       (madm_fmt),
      .madm_rec       (madm_rec),
      .mres_valid     (mres_valid),
      .mres_ready     (mres_ready),
      .mres_job       (mres_job),
      .mres_status    (mres_status),
      .mres_tier      (mres_tier),
      .mres_profile   (mres_profile),
      .mres_unit      (mres_unit),
      .mres_pool      (mres_pool),
      .mres_k         (mres_k),
      .mres_m         (mres_m),
      .mres_fmt       (mres_fmt),
      .mobj_valid     (mobj_valid),
      .mobj_ready     (mobj_ready),
      .mobj_data      (mobj_data),
      .mobj_bytes     (mobj_bytes),
      .mobj_last      (mobj_last),
      .mobj_job       (mobj_job),
      .mobj_clen      (mobj_clen),
      .mgo_valid      (mgo_valid),
      .mgo_ready      (mgo_ready),
      .mgo_job        (mgo_job),
      .mgo_ok         (mgo_ok),
      .mdone_valid    (mdone_valid),
      .mdone_ready    (mdone_ready),
      .mdone_job      (mdone_job),
      .mdone_ok       (mdone_ok),
      .mdone_clen     (mdone_clen),
      .mig_busy       (mig_busy),
      .rec_cmd_valid  (rd_cmd_valid[EN_RC_GREC]),
      .rec_cmd_ready  (rd_cmd_ready[EN_RC_GREC]),
      .rec_cmd_addr   (rd_cmd_addr[EN_RC_GREC*64+:64]),
      .rec_cmd_len    (rd_cmd_len[EN_RC_GREC*24+:24]),
      .rec_cmd_job    (rd_cmd_job[EN_RC_GREC*4+:4]),
      .rec_cmd_tagged (rd_cmd_tagged[EN_RC_GREC]),
      .rec_cmd_eop    (rd_cmd_eop[EN_RC_GREC]),
      .rec_dat_valid  (rd_dat_valid[EN_RC_GREC]),
      .rec_dat_data   (rd_dat_data[EN_RC_GREC*512+:512]),
      .rec_dat_bytes  (rd_dat_bytes[EN_RC_GREC*7+:7]),
      .rec_dat_eop    (rd_dat_eop[EN_RC_GREC]),
      .rec_dat_err    (rd_dat_err[EN_RC_GREC]),
      .rec_credit     (rd_credit[EN_RC_GREC]),
      .ver_cmd_valid  (rd_cmd_valid[EN_RC_GVER]),
      .ver_cmd_ready  (rd_cmd_ready[EN_RC_GVER]),
      .ver_cmd_addr   (rd_cmd_addr[EN_RC_GVER*64+:64]),
      .ver_cmd_len    (rd_cmd_len[EN_RC_GVER*24+:24]),
      .ver_cmd_job    (rd_cmd_job[EN_RC_GVER*4+:4]),
      .ver_cmd_tagged (rd_cmd_tagged[EN_RC_GVER]),
      .ver_cmd_eop    (rd_cmd_eop[EN_RC_GVER]),
      .ver_dat_valid  (rd_dat_valid[EN_RC_GVER]),
      .ver_dat_data   (rd_dat_data[EN_RC_GVER*512+:512]),
      .ver_dat_bytes  (rd_dat_bytes[EN_RC_GVER*7+:7]),
      .ver_dat_eop    (rd_dat_eop[EN_RC_GVER]),
      .ver_dat_err    (rd_dat_err[EN_RC_GVER]),
      .ver_credit     (rd_credit[EN_RC_GVER]),
      .pha_cmd_valid  (rd_cmd_valid[EN_RC_GPHA]),
      .pha_cmd_ready  (rd_cmd_ready[EN_RC_GPHA]),
      .pha_cmd_addr   (rd_cmd_addr[EN_RC_GPHA*64+:64]),
      .pha_cmd_len    (rd_cmd_len[EN_RC_GPHA*24+:24]),
      .pha_cmd_job    (rd_cmd_job[EN_RC_GPHA*4+:4]),
      .pha_cmd_tagged (rd_cmd_tagged[EN_RC_GPHA]),
      .pha_cmd_eop    (rd_cmd_eop[EN_RC_GPHA]),
      .pha_dat_valid  (rd_dat_valid[EN_RC_GPHA]),
      .pha_dat_data   (rd_dat_data[EN_RC_GPHA*512+:512]),
      .pha_dat_bytes  (rd_dat_bytes[EN_RC_GPHA*7+:7]),
      .pha_dat_eop    (rd_dat_eop[EN_RC_GPHA]),
      .pha_dat_err    (rd_dat_err[EN_RC_GPHA]),
      .pha_credit     (rd_credit[EN_RC_GPHA]),
      .phb_cmd_valid  (rd_cmd_valid[EN_RC_GPHB]),
      .phb_cmd_ready  (rd_cmd_ready[EN_RC_GPHB]),
      .phb_cmd_addr   (rd_cmd_addr[EN_RC_GPHB*64+:64]),
      .phb_cmd_len    (rd_cmd_len[EN_RC_GPHB*24+:24]),
      .phb_cmd_job    (rd_cmd_job[EN_RC_GPHB*4+:4]),
      .phb_cmd_tagged (rd_cmd_tagged[EN_RC_GPHB]),
      .phb_cmd_eop    (rd_cmd_eop[EN_RC_GPHB]),
      .phb_dat_valid  (rd_dat_valid[EN_RC_GPHB]),
      .phb_dat_data   (rd_dat_data[EN_RC_GPHB*512+:512]),
      .phb_dat_bytes  (rd_dat_bytes[EN_RC_GPHB*7+:7]),
      .phb_dat_eop    (rd_dat_eop[EN_RC_GPHB]),
      .phb_dat_err    (rd_dat_err[EN_RC_GPHB]),
      .phb_credit     (rd_credit[EN_RC_GPHB]),
      .rpt_cmd_valid  (wr_cmd_valid[EN_WC_GRPT]),
      .rpt_cmd_ready  (wr_cmd_ready[EN_WC_GRPT]),
      .rpt_cmd_addr   (wr_cmd_addr[EN_WC_GRPT*64+:64]),
      .rpt_cmd_len    (wr_cmd_len[EN_WC_GRPT*13+:13]),
      .rpt_cmd_job    (wr_cmd_job[EN_WC_GRPT*4+:4]),
      .rpt_cmd_tagged (wr_cmd_tagged[EN_WC_GRPT]),
      .rpt_dat_valid  (wr_dat_valid[EN_WC_GRPT]),
      .rpt_dat_ready  (wr_dat_ready[EN_WC_GRPT]),
      .rpt_dat_data   (wr_dat_data[EN_WC_GRPT*256+:256]),
      .rpt_dat_last   (wr_dat_last[EN_WC_GRPT]),
      .rpt_done_valid (wr_done_valid[EN_WC_GRPT]),
      .rpt_done_err   (wr_done_err[EN_WC_GRPT]),
      .lblk_valid     (lblk_valid),
      .lblk_ready     (lblk_ready),
      .lblk_clen      (lblk_clen),
      .lblk_ulen      (lblk_ulen),
      .ldin_valid     (ldin_valid),
      .ldin_ready     (ldin_ready),
      .ldin_data      (ldin_data),
      .ldin_bytes     (ldin_bytes),
      .ldin_last      (ldin_last),
      .ldout_valid    (ldout_valid),
      .ldout_ready    (ldout_ready),
      .ldout_data     (ldout_data),
      .ldout_bytes    (ldout_bytes),
      .ldout_last     (ldout_last),
      .ldout_err      (ldout_err),
      .list_cmd_valid (sgl_cmd_valid[EN_SP_DST]),
      .list_cmd_ready (sgl_cmd_ready[EN_SP_DST]),
      .list_cmd_addr  (sgl_cmd_addr[EN_SP_DST*64+:64]),
      .list_cmd_cnt   (sgl_cmd_cnt[EN_SP_DST*16+:16]),
      .list_cmd_job   (sgl_cmd_job[EN_SP_DST*4+:4]),
      .list_seg_valid (sgl_seg_valid[EN_SP_DST]),
      .list_seg_ready (sgl_seg_ready[EN_SP_DST]),
      .list_seg_addr  (sgl_seg_addr[EN_SP_DST*64+:64]),
      .list_seg_len   (sgl_seg_len[EN_SP_DST*32+:32]),
      .list_seg_last  (sgl_seg_last[EN_SP_DST]),
      .list_seg_err   (sgl_seg_err[EN_SP_DST]),
      .dst_cmd_valid  (wr_cmd_valid[EN_WC_GDST]),
      .dst_cmd_ready  (wr_cmd_ready[EN_WC_GDST]),
      .dst_cmd_addr   (wr_cmd_addr[EN_WC_GDST*64+:64]),
      .dst_cmd_len    (wr_cmd_len[EN_WC_GDST*13+:13]),
      .dst_cmd_job    (wr_cmd_job[EN_WC_GDST*4+:4]),
      .dst_cmd_tagged (wr_cmd_tagged[EN_WC_GDST]),
      .dst_dat_valid  (wr_dat_valid[EN_WC_GDST]),
      .dst_dat_ready  (wr_dat_ready[EN_WC_GDST]),
      .dst_dat_data   (wr_dat_data[EN_WC_GDST*256+:256]),
      .dst_dat_last   (wr_dat_last[EN_WC_GDST]),
      .dst_done_valid (wr_done_valid[EN_WC_GDST]),
      .dst_done_err   (wr_done_err[EN_WC_GDST]),
      .job_err        (job_err),
      .hfd_busy       (hfd_busy)
  );

  en_dma #(
      .RD_CLIENTS(EN_RD_CLIENTS_ALL),
      .WR_CLIENTS(EN_WR_CLIENTS_ALL),
      .CREDIT_W  (CREDIT_W),
      .RD_IDS    (RD_IDS),
      .RD_CREDITS(RD_CREDITS),
      .WR_IDS    (WR_IDS),
      .SGL_IDS   ({EN_ID_GSGL, EN_ID_SGL})
  ) u_dma (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .rd_cmd_valid     (rd_cmd_valid),
      .rd_cmd_ready     (rd_cmd_ready),
      .rd_cmd_addr      (rd_cmd_addr),
      .rd_cmd_len       (rd_cmd_len),
      .rd_cmd_job       (rd_cmd_job),
      .rd_cmd_tagged    (rd_cmd_tagged),
      .rd_cmd_eop       (rd_cmd_eop),
      .rd_dat_valid     (rd_dat_valid),
      .rd_dat_data      (rd_dat_data),
      .rd_dat_bytes     (rd_dat_bytes),
      .rd_dat_eop       (rd_dat_eop),
      .rd_dat_err       (rd_dat_err),
      .rd_credit        (rd_credit),
      .wr_cmd_valid     (wr_cmd_valid),
      .wr_cmd_ready     (wr_cmd_ready),
      .wr_cmd_addr      (wr_cmd_addr),
      .wr_cmd_len       (wr_cmd_len),
      .wr_cmd_job       (wr_cmd_job),
      .wr_cmd_tagged    (wr_cmd_tagged),
      .wr_dat_valid     (wr_dat_valid),
      .wr_dat_ready     (wr_dat_ready),
      .wr_dat_data      (wr_dat_data),
      .wr_dat_last      (wr_dat_last),
      .wr_done_valid    (wr_done_valid),
      .wr_done_err      (wr_done_err),
      .sgl_cmd_valid    (sgl_cmd_valid),
      .sgl_cmd_ready    (sgl_cmd_ready),
      .sgl_cmd_addr     (sgl_cmd_addr),
      .sgl_cmd_cnt      (sgl_cmd_cnt),
      .sgl_cmd_job      (sgl_cmd_job),
      .sgl_seg_valid    (sgl_seg_valid),
      .sgl_seg_ready    (sgl_seg_ready),
      .sgl_seg_addr     (sgl_seg_addr),
      .sgl_seg_len      (sgl_seg_len),
      .sgl_seg_last     (sgl_seg_last),
      .sgl_seg_err      (sgl_seg_err),
      .job_start_valid  (job_start_valid),
      .job_start_job    (job_start_job),
      .split_short_valid(split_short_valid),
      .split_short_job  (split_short_job),
      .job_busy         (job_busy),
      .job_err          (job_err),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awlock     (m_axi_awlock),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arlock     (m_axi_arlock),
      .m_axi_arcache    (m_axi_arcache),
      .m_axi_arprot     (m_axi_arprot),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready)
  );

endmodule
