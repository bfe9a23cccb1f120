module en_host #(
    parameter integer QUEUES  = 64,
    // verilator lint_off UNUSEDPARAM
    // en_dma starts client 0 with these credits, and every beat is taken as it arrives
    parameter integer CREDITS = 4,
    // verilator lint_on UNUSEDPARAM
    parameter integer SLOTS   = 16
) (
    input wire clk,
    input wire rst_n,
    input wire [15:0] s_axil_awaddr,
    input wire [2:0] s_axil_awprot,
    input wire s_axil_awvalid,
    output wire s_axil_awready,
    input wire [31:0] s_axil_wdata,
    input wire [3:0] s_axil_wstrb,
    input wire s_axil_wvalid,
    output wire s_axil_wready,
    output wire [1:0] s_axil_bresp,
    output wire s_axil_bvalid,
    input wire s_axil_bready,
    input wire [15:0] s_axil_araddr,
    input wire [2:0] s_axil_arprot,
    input wire s_axil_arvalid,
    output wire s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [1:0] s_axil_rresp,
    output wire s_axil_rvalid,
    input wire s_axil_rready,
    output wire treg_valid,
    output wire treg_write,
    output wire [15:0] treg_addr,
    output wire [31:0] treg_wdata,
    input wire treg_done,
    input wire [31:0] treg_rdata,
    input wire treg_err,
    output wire creg_valid,
    output wire creg_write,
    output wire [15:0] creg_addr,
    output wire [31:0] creg_wdata,
    input wire creg_done,
    input wire [31:0] creg_rdata,
    input wire creg_err,
    output wire job_start_valid,
    output wire [3:0] job_start_job,
    output wire rd_cmd_valid,
    input wire rd_cmd_ready,
    output wire [63:0] rd_cmd_addr,
    output wire [23:0] rd_cmd_len,
    output wire [3:0] rd_cmd_job,
    output wire rd_cmd_tagged,
    output wire rd_cmd_eop,
    input wire rd_dat_valid,
    input wire [511:0] rd_dat_data,
    input wire [6:0] rd_dat_bytes,
    input wire rd_dat_eop,
    input wire rd_dat_err,
    output wire rd_credit,
    output wire adm_valid,
    input wire adm_ready,
    output wire [3:0] adm_job,
    output wire [5:0] adm_queue,
    output wire [31:0] adm_len,
    output wire [63:0] adm_ctime,
    output wire [5:0] adm_policy,
    output wire [63:0] adm_sgl,
    output wire [15:0] adm_sglcnt,
    output wire [63:0] adm_rec,
    output wire gadm_valid,
    input wire gadm_ready,
    output wire [3:0] gadm_job,
    output wire [5:0] gadm_queue,
    output wire [7:0] gadm_op,
    output wire [63:0] gadm_rec,
    output wire [63:0] gadm_sgl,
    output wire [15:0] gadm_sglcnt,
    output wire [19:0] gadm_erase,
    output wire [63:0] gadm_aux,
    output wire [31:0] gadm_auxlen,
    output wire [7:0] hprof_busy,
    input wire tcpl_valid,
    output wire tcpl_ready,
    input wire [3:0] tcpl_job,
    input wire [7:0] tcpl_status,
    input wire scpl_valid,
    output wire scpl_ready,
    input wire [3:0] scpl_job,
    input wire [1:0] scpl_tier,
    input wire [2:0] scpl_profile,
    input wire [1:0] scpl_unit,
    input wire [3:0] scpl_pool,
    input wire [4:0] scpl_k,
    input wire [2:0] scpl_m,
    input wire [31:0] scpl_clen,
    input wire gcpl_valid,
    output wire gcpl_ready,
    input wire [3:0] gcpl_job,
    input wire [7:0] gcpl_status,
    input wire [1:0] gcpl_tier,
    input wire [2:0] gcpl_profile,
    input wire [1:0] gcpl_unit,
    input wire [3:0] gcpl_pool,
    input wire [31:0] gcpl_clen,
    input wire [31:0] gcpl_len,
    input wire [63:0] gcpl_result,
    input wire gcpl_rel,
    input wire [15:0] job_busy,
    input wire [15:0] job_err,
    input wire [3:0] hfc_busy,
    input wire [2:0] hfd_busy,
    output wire jrel_valid,
    output wire [3:0] jrel_job,
    output wire jrel_abort,
    output wire wr_cmd_valid,
    input wire wr_cmd_ready,
    output wire [63:0] wr_cmd_addr,
    output wire [12:0] wr_cmd_len,
    output wire [3:0] wr_cmd_job,
    output wire wr_cmd_tagged,
    output wire wr_dat_valid,
    input wire wr_dat_ready,
    output wire [255:0] wr_dat_data,
    output wire wr_dat_last,
    input wire wr_done_valid,
    input wire wr_done_err
);

  wire cfg_enable;
  wire [QUEUES-1:0] cfg_q_enable;
  wire [QUEUES-1:0] cfg_q_drain;
  wire [QUEUES*8-1:0] cfg_q_weight;
  wire [QUEUES*4-1:0] cfg_q_size;
  wire [QUEUES*12-1:0] cfg_q_sq_tail;
  wire [QUEUES*12-1:0] cfg_q_cq_head;
  wire [QUEUES*8-1:0] cfg_q_coal_count;
  wire [QUEUES-1:0] cfg_q_reset;
  wire [QUEUES-1:0] cfg_q_rerr_clear;
  wire cfg_msi_error_clear;
  wire [QUEUES*12-1:0] sts_q_sq_head;
  wire [QUEUES*12-1:0] sts_q_cq_tail;
  wire [QUEUES*16-1:0] sts_q_lost;
  wire [QUEUES*5-1:0] sts_q_inflight;
  wire [QUEUES-1:0] sts_q_pending;
  wire [QUEUES-1:0] sts_q_fetching;
  wire [4:0] sts_jobs;
  wire sts_msi_error;
  wire [QUEUES-1:0] cpl_q_rerr;
  wire cpl_cqerr_valid;
  wire [5:0] cpl_cqerr_queue;
  wire [QUEUES-1:0] cpl_q_room;
  wire [15:0] cpl_slot_free;
  wire alloc_valid;
  wire [3:0] alloc_job;
  wire [5:0] alloc_queue;
  wire [11:0] alloc_index;
  wire dec_valid;
  wire [3:0] dec_job;
  wire dec_err;
  wire dec_invalid;
  wire [15:0] dec_cmd_id;
  wire [31:0] dec_len;
  wire reg_ctx_rd_req;
  wire [5:0] reg_ctx_rd_queue;
  wire reg_ctx_rd_grant;
  wire reg_ctx_wr_valid;
  wire [5:0] reg_ctx_wr_queue;
  wire [57:0] reg_ctx_wr_sq_base;
  wire [58:0] reg_ctx_wr_cq_base;
  wire [61:0] reg_ctx_wr_msi_addr;
  wire [31:0] reg_ctx_wr_msi_data;
  wire [23:0] reg_ctx_wr_coal_time;
  wire fetch_ctx_rd_req;
  wire [5:0] fetch_ctx_rd_queue;
  wire fetch_ctx_rd_grant;
  wire cpl_ctx_rd_req;
  wire [5:0] cpl_ctx_rd_queue;
  wire cpl_ctx_rd_grant;
  wire [57:0] ctx_sq_base;
  wire [58:0] ctx_cq_base;
  wire [61:0] ctx_msi_addr;
  wire [31:0] ctx_msi_data;
  wire [23:0] ctx_coal_time;

  en_host_regs #(
      .QUEUES(QUEUES)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .treg_valid(treg_valid),
      .treg_write(treg_write),
      .treg_addr(treg_addr),
      .treg_wdata(treg_wdata),
      .treg_done(treg_done),
      .treg_rdata(treg_rdata),
      .treg_err(treg_err),
      .creg_valid(creg_valid),
      .creg_write(creg_write),
      .creg_addr(creg_addr),
      .creg_wdata(creg_wdata),
      .creg_done(creg_done),
      .creg_rdata(creg_rdata),
      .creg_err(creg_err),
      .cfg_enable(cfg_enable),
      .cfg_q_enable(cfg_q_enable),
      .cfg_q_drain(cfg_q_drain),
      .cfg_q_weight(cfg_q_weight),
      .cfg_q_size(cfg_q_size),
      .cfg_q_sq_tail(cfg_q_sq_tail),
      .cfg_q_cq_head(cfg_q_cq_head),
      .cfg_q_coal_count(cfg_q_coal_count),
      .cfg_q_reset(cfg_q_reset),
      .cfg_q_rerr_clear(cfg_q_rerr_clear),
      .cfg_msi_error_clear(cfg_msi_error_clear),
      .sts_q_sq_head(sts_q_sq_head),
      .sts_q_cq_tail(sts_q_cq_tail),
      .sts_q_rerr(cpl_q_rerr),
      .sts_q_lost(sts_q_lost),
      .sts_q_inflight(sts_q_inflight),
      .sts_q_pending(sts_q_pending),
      .sts_q_fetching(sts_q_fetching),
      .sts_jobs(sts_jobs),
      .sts_msi_error(sts_msi_error),
      .sts_arc_busy({hfd_busy, hfc_busy}),
      .ctx_rd_req(reg_ctx_rd_req),
      .ctx_rd_queue(reg_ctx_rd_queue),
      .ctx_rd_grant(reg_ctx_rd_grant),
      .ctx_wr_valid(reg_ctx_wr_valid),
      .ctx_wr_queue(reg_ctx_wr_queue),
      .ctx_wr_sq_base(reg_ctx_wr_sq_base),
      .ctx_wr_cq_base(reg_ctx_wr_cq_base),
      .ctx_wr_msi_addr(reg_ctx_wr_msi_addr),
      .ctx_wr_msi_data(reg_ctx_wr_msi_data),
      .ctx_wr_coal_time(reg_ctx_wr_coal_time),
      .ctx_sq_base(ctx_sq_base),
      .ctx_cq_base(ctx_cq_base),
      .ctx_msi_addr(ctx_msi_addr),
      .ctx_msi_data(ctx_msi_data),
      .ctx_coal_time(ctx_coal_time)
  );

  en_host_ctx #(
      .QUEUES(QUEUES)
  ) u_ctx (
      .clk(clk),
      .rst_n(rst_n),
      .reg_rd_req(reg_ctx_rd_req),
      .reg_rd_queue(reg_ctx_rd_queue),
      .reg_rd_grant(reg_ctx_rd_grant),
      .reg_wr_valid(reg_ctx_wr_valid),
      .reg_wr_queue(reg_ctx_wr_queue),
      .reg_wr_sq_base(reg_ctx_wr_sq_base),
      .reg_wr_cq_base(reg_ctx_wr_cq_base),
      .reg_wr_msi_addr(reg_ctx_wr_msi_addr),
      .reg_wr_msi_data(reg_ctx_wr_msi_data),
      .reg_wr_coal_time(reg_ctx_wr_coal_time),
      .fetch_rd_req(fetch_ctx_rd_req),
      .fetch_rd_queue(fetch_ctx_rd_queue),
      .fetch_rd_grant(fetch_ctx_rd_grant),
      .cpl_rd_req(cpl_ctx_rd_req),
      .cpl_rd_queue(cpl_ctx_rd_queue),
      .cpl_rd_grant(cpl_ctx_rd_grant),
      .ctx_sq_base(ctx_sq_base),
      .ctx_cq_base(ctx_cq_base),
      .ctx_msi_addr(ctx_msi_addr),
      .ctx_msi_data(ctx_msi_data),
      .ctx_coal_time(ctx_coal_time)
  );

  en_host_fetch #(
      .QUEUES(QUEUES),
      .SLOTS (SLOTS)
  ) u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_enable(cfg_enable),
      .cfg_q_enable(cfg_q_enable),
      .cfg_q_drain(cfg_q_drain),
      .cfg_q_weight(cfg_q_weight),
      .cfg_q_size(cfg_q_size),
      .cfg_q_sq_tail(cfg_q_sq_tail),
      .cfg_q_reset(cfg_q_reset),
      .ctx_rd_req(fetch_ctx_rd_req),
      .ctx_rd_queue(fetch_ctx_rd_queue),
      .ctx_rd_grant(fetch_ctx_rd_grant),
      .ctx_sq_base(ctx_sq_base),
      .cpl_q_rerr(cpl_q_rerr),
      .cpl_cqerr_valid(cpl_cqerr_valid),
      .cpl_cqerr_queue(cpl_cqerr_queue),
      .cpl_q_room(cpl_q_room),
      .cpl_slot_free(cpl_slot_free),
      .sts_q_sq_head(sts_q_sq_head),
      .sts_q_pending(sts_q_pending),
      .sts_q_fetching(sts_q_fetching),
      .alloc_valid(alloc_valid),
      .alloc_job(alloc_job),
      .alloc_queue(alloc_queue),
      .alloc_index(alloc_index),
      .job_start_valid(job_start_valid),
      .job_start_job(job_start_job),
      .rd_cmd_valid(rd_cmd_valid),
      .rd_cmd_ready(rd_cmd_ready),
      .rd_cmd_addr(rd_cmd_addr),
      .rd_cmd_len(rd_cmd_len),
      .rd_cmd_job(rd_cmd_job),
      .rd_cmd_tagged(rd_cmd_tagged),
      .rd_cmd_eop(rd_cmd_eop),
      .rd_dat_valid(rd_dat_valid),
      .rd_dat_data(rd_dat_data),
      .rd_dat_bytes(rd_dat_bytes),
      .rd_dat_eop(rd_dat_eop),
      .rd_dat_err(rd_dat_err),
      .rd_credit(rd_credit),
      .dec_valid(dec_valid),
      .dec_job(dec_job),
      .dec_err(dec_err),
      .dec_invalid(dec_invalid),
      .dec_cmd_id(dec_cmd_id),
      .dec_len(dec_len),
      .adm_valid(adm_valid),
      .adm_ready(adm_ready),
      .adm_job(adm_job),
      .adm_queue(adm_queue),
      .adm_len(adm_len),
      .adm_ctime(adm_ctime),
      .adm_policy(adm_policy),
      .adm_sgl(adm_sgl),
      .adm_sglcnt(adm_sglcnt),
      .adm_rec(adm_rec),
      .gadm_valid(gadm_valid),
      .gadm_ready(gadm_ready),
      .gadm_job(gadm_job),
      .gadm_queue(gadm_queue),
      .gadm_op(gadm_op),
      .gadm_rec(gadm_rec),
      .gadm_sgl(gadm_sgl),
      .gadm_sglcnt(gadm_sglcnt),
      .gadm_erase(gadm_erase),
      .gadm_aux(gadm_aux),
      .gadm_auxlen(gadm_auxlen),
      .hprof_busy(hprof_busy)
  );

  en_host_cpl #(
      .QUEUES(QUEUES),
      .SLOTS (SLOTS)
  ) u_cpl (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_q_size(cfg_q_size),
      .cfg_q_cq_head(cfg_q_cq_head),
      .cfg_q_coal_count(cfg_q_coal_count),
      .cfg_q_reset(cfg_q_reset),
      .cfg_q_rerr_clear(cfg_q_rerr_clear),
      .cfg_msi_error_clear(cfg_msi_error_clear),
      .ctx_rd_req(cpl_ctx_rd_req),
      .ctx_rd_queue(cpl_ctx_rd_queue),
      .ctx_rd_grant(cpl_ctx_rd_grant),
      .ctx_cq_base(ctx_cq_base),
      .ctx_msi_addr(ctx_msi_addr),
      .ctx_msi_data(ctx_msi_data),
      .ctx_coal_time(ctx_coal_time),
      .alloc_valid(alloc_valid),
      .alloc_job(alloc_job),
      .alloc_queue(alloc_queue),
      .alloc_index(alloc_index),
      .dec_valid(dec_valid),
      .dec_job(dec_job),
      .dec_err(dec_err),
      .dec_invalid(dec_invalid),
      .dec_cmd_id(dec_cmd_id),
      .dec_len(dec_len),
      .tcpl_valid(tcpl_valid),
      .tcpl_ready(tcpl_ready),
      .tcpl_job(tcpl_job),
      .tcpl_status(tcpl_status),
      .scpl_valid(scpl_valid),
      .scpl_ready(scpl_ready),
      .scpl_job(scpl_job),
      .scpl_tier(scpl_tier),
      .scpl_profile(scpl_profile),
      .scpl_unit(scpl_unit),
      .scpl_pool(scpl_pool),
      .scpl_k(scpl_k),
      .scpl_m(scpl_m),
      .scpl_clen(scpl_clen),
      .gcpl_valid(gcpl_valid),
      .gcpl_ready(gcpl_ready),
      .gcpl_job(gcpl_job),
      .gcpl_status(gcpl_status),
      .gcpl_tier(gcpl_tier),
      .gcpl_profile(gcpl_profile),
      .gcpl_unit(gcpl_unit),
      .gcpl_pool(gcpl_pool),
      .gcpl_clen(gcpl_clen),
      .gcpl_len(gcpl_len),
      .gcpl_result(gcpl_result),
      .gcpl_rel(gcpl_rel),
      .job_busy(job_busy),
      .job_err(job_err),
      .jrel_valid(jrel_valid),
      .jrel_job(jrel_job),
      .jrel_abort(jrel_abort),
      .wr_cmd_valid(wr_cmd_valid),
      .wr_cmd_ready(wr_cmd_ready),
      .wr_cmd_addr(wr_cmd_addr),
      .wr_cmd_len(wr_cmd_len),
      .wr_cmd_job(wr_cmd_job),
      .wr_cmd_tagged(wr_cmd_tagged),
      .wr_dat_valid(wr_dat_valid),
      .wr_dat_ready(wr_dat_ready),
      .wr_dat_data(wr_dat_data),
      .wr_dat_last(wr_dat_last),
      .wr_done_valid(wr_done_valid),
      .wr_done_err(wr_done_err),
      .cpl_q_rerr(cpl_q_rerr),
      .cpl_cqerr_valid(cpl_cqerr_valid),
      .cpl_cqerr_queue(cpl_cqerr_queue),
      .cpl_q_room(cpl_q_room),
      .cpl_slot_free(cpl_slot_free),
      .sts_q_cq_tail(sts_q_cq_tail),
      .sts_q_lost(sts_q_lost),
      .sts_q_inflight(sts_q_inflight),
      .sts_jobs(sts_jobs),
      .sts_msi_error(sts_msi_error)
  );

endmodule
