module en_dma #(
    parameter integer                           RD_CLIENTS = 6,
    parameter integer                           WR_CLIENTS = 3,
    parameter integer                           CREDIT_W   = 8,
    parameter         [       RD_CLIENTS*4-1:0] RD_IDS     = {4'd6, 4'd5, 4'd4, 4'd3, 4'd1, 4'd0},
    parameter         [RD_CLIENTS*CREDIT_W-1:0] RD_CREDITS = {RD_CLIENTS{8'd32}},
    parameter         [       WR_CLIENTS*4-1:0] WR_IDS     = {4'd2, 4'd1, 4'd0},
    parameter         [                    7:0] SGL_IDS    = {4'd11, 4'd2},
    parameter integer                           WR_STAGE   = 32,
    parameter integer                           RD_CAP     = 16
) (
    input  wire                      clk,
    input  wire                      rst_n,
    // read clients
    input  wire [    RD_CLIENTS-1:0] rd_cmd_valid,
    output wire [    RD_CLIENTS-1:0] rd_cmd_ready,
    input  wire [ RD_CLIENTS*64-1:0] rd_cmd_addr,
    input  wire [ RD_CLIENTS*24-1:0] rd_cmd_len,
    input  wire [  RD_CLIENTS*4-1:0] rd_cmd_job,
    input  wire [    RD_CLIENTS-1:0] rd_cmd_tagged,
    input  wire [    RD_CLIENTS-1:0] rd_cmd_eop,
    output wire [    RD_CLIENTS-1:0] rd_dat_valid,
    output wire [RD_CLIENTS*512-1:0] rd_dat_data,
    output wire [  RD_CLIENTS*7-1:0] rd_dat_bytes,
    output wire [    RD_CLIENTS-1:0] rd_dat_eop,
    output wire [    RD_CLIENTS-1:0] rd_dat_err,
    input  wire [    RD_CLIENTS-1:0] rd_credit,
    // write clients
    input  wire [    WR_CLIENTS-1:0] wr_cmd_valid,
    output wire [    WR_CLIENTS-1:0] wr_cmd_ready,
    input  wire [ WR_CLIENTS*64-1:0] wr_cmd_addr,
    input  wire [ WR_CLIENTS*13-1:0] wr_cmd_len,
    input  wire [  WR_CLIENTS*4-1:0] wr_cmd_job,
    input  wire [    WR_CLIENTS-1:0] wr_cmd_tagged,
    input  wire [    WR_CLIENTS-1:0] wr_dat_valid,
    output wire [    WR_CLIENTS-1:0] wr_dat_ready,
    input  wire [WR_CLIENTS*256-1:0] wr_dat_data,
    // verilator lint_off UNUSEDSIGNAL
    // the word count comes from len, last is only checked
    input  wire [    WR_CLIENTS-1:0] wr_dat_last,
    // verilator lint_on UNUSEDSIGNAL
    output wire [    WR_CLIENTS-1:0] wr_done_valid,
    output wire [    WR_CLIENTS-1:0] wr_done_err,
    // sgl walker, source lists on port 0 and destination lists on port 1
    input  wire [               1:0] sgl_cmd_valid,
    output wire [               1:0] sgl_cmd_ready,
    input  wire [             127:0] sgl_cmd_addr,
    input  wire [              31:0] sgl_cmd_cnt,
    input  wire [               7:0] sgl_cmd_job,
    output wire [               1:0] sgl_seg_valid,
    input  wire [               1:0] sgl_seg_ready,
    output wire [             127:0] sgl_seg_addr,
    output wire [              63:0] sgl_seg_len,
    output wire [               1:0] sgl_seg_last,
    output wire [               1:0] sgl_seg_err,
    // jobs
    input  wire                      job_start_valid,
    input  wire [               3:0] job_start_job,
    input  wire                      split_short_valid,
    input  wire [               3:0] split_short_job,
    output wire [              15:0] job_busy,
    output wire [              15:0] job_err,
    // axi4 manager
    output wire [               3:0] m_axi_awid,
    output wire [              63:0] m_axi_awaddr,
    output wire [               7:0] m_axi_awlen,
    output wire [               2:0] m_axi_awsize,
    output wire [               1:0] m_axi_awburst,
    output wire                      m_axi_awlock,
    output wire [               3:0] m_axi_awcache,
    output wire [               2:0] m_axi_awprot,
    output wire                      m_axi_awvalid,
    input  wire                      m_axi_awready,
    output wire [             511:0] m_axi_wdata,
    output wire [              63:0] m_axi_wstrb,
    output wire                      m_axi_wlast,
    output wire                      m_axi_wvalid,
    input  wire                      m_axi_wready,
    input  wire [               3:0] m_axi_bid,
    input  wire [               1:0] m_axi_bresp,
    input  wire                      m_axi_bvalid,
    output wire                      m_axi_bready,
    output wire [               3:0] m_axi_arid,
    output wire [              63:0] m_axi_araddr,
    output wire [               7:0] m_axi_arlen,
    output wire [               2:0] m_axi_arsize,
    output wire [               1:0] m_axi_arburst,
    output wire                      m_axi_arlock,
    output wire [               3:0] m_axi_arcache,
    output wire [               2:0] m_axi_arprot,
    output wire                      m_axi_arvalid,
    input  wire                      m_axi_arready,
    input  wire [               3:0] m_axi_rid,
    input  wire [             511:0] m_axi_rdata,
    input  wire [               1:0] m_axi_rresp,
    // verilator lint_off UNUSEDSIGNAL
    // beats are counted against the burst length, rlast is only checked
    input  wire                      m_axi_rlast,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                      m_axi_rvalid,
    output wire                      m_axi_rready
);

  // verilator lint_off UNUSEDPARAM
  // the shared constants file defines far more names than one unit uses
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer SGL_PORTS = 2;
  localparam integer RC = RD_CLIENTS + SGL_PORTS;
  localparam integer RC_W = $clog2(RC);
  localparam integer SLOT_W = $clog2(EN_RD_OUTST);
  localparam integer TQ_W = 10 + SLOT_W + RC_W;
  localparam integer QUEUE_W = 29 + SLOT_W;
  // enough list beats in flight for one entry a cycle on each port at the memory latency
  localparam integer SGL_BEATS = 64;
  localparam integer SGL_CAP = 4;
  localparam [RC*8-1:0] CAPS = {{SGL_PORTS{SGL_CAP[7:0]}}, {RD_CLIENTS{RD_CAP[7:0]}}};
  localparam [RC*CREDIT_W-1:0] CREDITS = {{SGL_PORTS{SGL_BEATS[CREDIT_W-1:0]}}, RD_CREDITS};
  localparam [2:0] AXI_SIZE_64 = 3'd6;
  localparam [1:0] AXI_BURST_INCR = 2'b01;
  localparam [3:0] AXI_CACHE = 4'b0011;

  assign m_axi_awsize  = AXI_SIZE_64;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = AXI_CACHE;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_arsize  = AXI_SIZE_64;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = AXI_CACHE;
  assign m_axi_arprot  = 3'b000;

  // the walker's ports are the last read clients
  wire [SGL_PORTS-1:0] sgl_rd_valid;
  wire [SGL_PORTS-1:0] sgl_rd_ready;
  wire [SGL_PORTS*64-1:0] sgl_rd_addr;
  wire [SGL_PORTS*24-1:0] sgl_rd_len;
  wire [SGL_PORTS*4-1:0] sgl_rd_job;
  wire [SGL_PORTS-1:0] sgl_rd_eop;
  wire [SGL_PORTS-1:0] sgl_credit;

  wire [RC-1:0] all_cmd_valid = {sgl_rd_valid, rd_cmd_valid};
  wire [RC-1:0] all_cmd_ready;
  wire [RC-1:0] all_cmd_tagged = {{SGL_PORTS{1'b1}}, rd_cmd_tagged};
  wire [RC*4-1:0] all_cmd_job = {sgl_rd_job, rd_cmd_job};
  wire [RC-1:0] all_dat_valid;
  wire [RC*512-1:0] all_dat_data;
  wire [RC*7-1:0] all_dat_bytes;
  wire [RC-1:0] all_dat_eop;
  wire [RC-1:0] all_dat_err;

  assign rd_cmd_ready = all_cmd_ready[RD_CLIENTS-1:0];
  assign sgl_rd_ready = all_cmd_ready[RC-1:RD_CLIENTS];
  assign rd_dat_valid = all_dat_valid[RD_CLIENTS-1:0];
  assign rd_dat_data  = all_dat_data[RD_CLIENTS*512-1:0];
  assign rd_dat_bytes = all_dat_bytes[RD_CLIENTS*7-1:0];
  assign rd_dat_eop   = all_dat_eop[RD_CLIENTS-1:0];
  assign rd_dat_err   = all_dat_err[RD_CLIENTS-1:0];

  wire                   tq_push_valid;
  wire [            3:0] tq_push_id;
  wire [       TQ_W-1:0] tq_push_data;
  wire                   tq_push_ready;
  wire [           15:0] tq_id_empty;
  wire [            3:0] tq_look_id;
  wire [       TQ_W-1:0] tq_look_data;
  wire                   tq_pop;
  wire                   inj_valid;
  wire                   inj_last_unused;
  wire                   tq_look_valid_unused;
  wire [            6:0] tq_count_unused;
  wire                   skid_overrun_unused;
  wire [SGL_PORTS*7-1:0] sgl_bytes_unused = all_dat_bytes[RC*7-1:RD_CLIENTS*7];
  wire [            3:0] inj_id;
  wire                   inj_take;
  wire                   rd_err_valid;
  wire [            3:0] rd_err_job;
  wire                   rd_done_valid;
  wire [            3:0] rd_done_job;
  wire                   slot_ready;
  wire [     SLOT_W-1:0] slot_id;
  wire                   slot_take;
  wire [         RC-1:0] queue_room;
  wire [         RC-1:0] queue_push;
  wire [ RC*QUEUE_W-1:0] queue_data;
  wire                   buf_valid;
  wire [       RC_W-1:0] buf_client;
  wire [            5:0] buf_lo;
  wire [            6:0] buf_bytes;
  wire                   buf_eop;
  wire                   buf_err;
  wire [          511:0] buf_data;
  wire                   buf_done;
  wire [            3:0] buf_job;

  en_dma_rd_issue #(
      .CLIENTS (RC),
      .CREDIT_W(CREDIT_W),
      .IDS     ({SGL_IDS, RD_IDS}),
      .CREDITS (CREDITS),
      .SLOT_W  (SLOT_W),
      .QUEUE_W (QUEUE_W),
      .TQ_W    (TQ_W)
  ) u_rd_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmd_valid    (all_cmd_valid),
      .cmd_ready    (all_cmd_ready),
      .cmd_addr     ({sgl_rd_addr, rd_cmd_addr}),
      .cmd_len      ({sgl_rd_len, rd_cmd_len}),
      .cmd_job      (all_cmd_job),
      .cmd_tagged   (all_cmd_tagged),
      .cmd_eop      ({sgl_rd_eop, rd_cmd_eop}),
      .job_err      (job_err),
      .slot_ready   (slot_ready),
      .slot_id      (slot_id),
      .slot_take    (slot_take),
      .queue_room   (queue_room),
      .queue_push   (queue_push),
      .queue_data   (queue_data),
      .tq_push_valid(tq_push_valid),
      .tq_push_id   (tq_push_id),
      .tq_push_data (tq_push_data),
      .tq_push_ready(tq_push_ready),
      .tq_id_empty  (tq_id_empty),
      .inj_valid    (inj_valid),
      .inj_id       (inj_id),
      .inj_last     (inj_last_unused),
      .inj_take     (inj_take),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready)
  );

  en_dma_tagq #(
      .TAGS  (EN_RD_OUTST),
      .IDS   (16),
      .DATA_W(TQ_W)
  ) u_rd_tagq (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(tq_push_valid),
      .push_id   (tq_push_id),
      .push_data (tq_push_data),
      .push_ready(tq_push_ready),
      .look_id   (tq_look_id),
      .look_valid(tq_look_valid_unused),
      .look_data (tq_look_data),
      .pop_valid (tq_pop),
      .id_empty  (tq_id_empty),
      .tag_count (tq_count_unused)
  );

  en_dma_rd_buf #(
      .CLIENTS (RC),
      .CREDIT_W(CREDIT_W),
      .CREDITS (CREDITS),
      .CAPS    (CAPS),
      .SLOTS   (EN_RD_OUTST),
      .SLOT_W  (SLOT_W),
      .QUEUE_W (QUEUE_W),
      .TQ_W    (TQ_W)
  ) u_rd_buf (
      .clk         (clk),
      .rst_n       (rst_n),
      .m_axi_rid   (m_axi_rid),
      .m_axi_rdata (m_axi_rdata),
      .m_axi_rresp (m_axi_rresp),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .inj_valid   (inj_valid),
      .inj_id      (inj_id),
      .inj_take    (inj_take),
      .tq_look_id  (tq_look_id),
      .tq_look_data(tq_look_data),
      .tq_pop      (tq_pop),
      .slot_ready  (slot_ready),
      .slot_id     (slot_id),
      .slot_take   (slot_take),
      .queue_push  (queue_push),
      .queue_data  (queue_data),
      .queue_room  (queue_room),
      .credit_ret  ({sgl_credit, rd_credit}),
      .err_valid   (rd_err_valid),
      .err_job     (rd_err_job),
      .out_valid   (buf_valid),
      .out_client  (buf_client),
      .out_lo      (buf_lo),
      .out_bytes   (buf_bytes),
      .out_eop     (buf_eop),
      .out_err     (buf_err),
      .out_data    (buf_data),
      .out_done    (buf_done),
      .out_job     (buf_job)
  );

  en_dma_rd_pack #(
      .CLIENTS(RC)
  ) u_rd_pack (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (buf_valid),
      .in_client   (buf_client),
      .in_lo       (buf_lo),
      .in_bytes    (buf_bytes),
      .in_eop      (buf_eop),
      .in_err      (buf_err),
      .in_data     (buf_data),
      .in_done     (buf_done),
      .in_job      (buf_job),
      .dat_valid   (all_dat_valid),
      .dat_data    (all_dat_data),
      .dat_bytes   (all_dat_bytes),
      .dat_eop     (all_dat_eop),
      .dat_err     (all_dat_err),
      .done_valid  (rd_done_valid),
      .done_job    (rd_done_job),
      .skid_overrun(skid_overrun_unused)
  );

  en_dma_sgl #(
      .PORTS(SGL_PORTS),
      .BEATS(SGL_BEATS)
  ) u_sgl (
      .clk          (clk),
      .rst_n        (rst_n),
      .sgl_cmd_valid(sgl_cmd_valid),
      .sgl_cmd_ready(sgl_cmd_ready),
      .sgl_cmd_addr (sgl_cmd_addr),
      .sgl_cmd_cnt  (sgl_cmd_cnt),
      .sgl_cmd_job  (sgl_cmd_job),
      .sgl_seg_valid(sgl_seg_valid),
      .sgl_seg_ready(sgl_seg_ready),
      .sgl_seg_addr (sgl_seg_addr),
      .sgl_seg_len  (sgl_seg_len),
      .sgl_seg_last (sgl_seg_last),
      .sgl_seg_err  (sgl_seg_err),
      .rd_valid     (sgl_rd_valid),
      .rd_ready     (sgl_rd_ready),
      .rd_addr      (sgl_rd_addr),
      .rd_len       (sgl_rd_len),
      .rd_job       (sgl_rd_job),
      .rd_eop       (sgl_rd_eop),
      .dat_valid    (all_dat_valid[RC-1:RD_CLIENTS]),
      .dat_data     (all_dat_data[RC*512-1:RD_CLIENTS*512]),
      .dat_eop      (all_dat_eop[RC-1:RD_CLIENTS]),
      .dat_err      (all_dat_err[RC-1:RD_CLIENTS]),
      .credit       (sgl_credit)
  );

  wire       wr_err_valid;
  wire [3:0] wr_err_job;
  wire       wr_bdone_valid;
  wire [3:0] wr_bdone_job;
  wire       wr_ldone_valid;
  wire [3:0] wr_ldone_job;

  en_dma_wr #(
      .CLIENTS(WR_CLIENTS),
      .IDS    (WR_IDS),
      .STAGE  (WR_STAGE),
      .TAGS   (EN_WR_OUTST)
  ) u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmd_valid    (wr_cmd_valid),
      .cmd_ready    (wr_cmd_ready),
      .cmd_addr     (wr_cmd_addr),
      .cmd_len      (wr_cmd_len),
      .cmd_job      (wr_cmd_job),
      .cmd_tagged   (wr_cmd_tagged),
      .dat_valid    (wr_dat_valid),
      .dat_ready    (wr_dat_ready),
      .dat_data     (wr_dat_data),
      .done_valid   (wr_done_valid),
      .done_err     (wr_done_err),
      .job_err      (job_err),
      .err_valid    (wr_err_valid),
      .err_job      (wr_err_job),
      .bdone_valid  (wr_bdone_valid),
      .bdone_job    (wr_bdone_job),
      .ldone_valid  (wr_ldone_valid),
      .ldone_job    (wr_ldone_job),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready)
  );

  // job accounting
  en_dma_job #(
      .INCS (RC + WR_CLIENTS),
      .DECS (3),
      .ERRS (3),
      .CNT_W(8)
  ) u_job (
      .clk(clk),
      .rst_n(rst_n),
      .job_start_valid(job_start_valid),
      .job_start_job(job_start_job),
      .inc_valid({
        wr_cmd_valid & wr_cmd_ready & wr_cmd_tagged, all_cmd_valid & all_cmd_ready & all_cmd_tagged
      }),
      .inc_job({wr_cmd_job, all_cmd_job}),
      .dec_valid({wr_ldone_valid, wr_bdone_valid, rd_done_valid}),
      .dec_job({wr_ldone_job, wr_bdone_job, rd_done_job}),
      .err_valid({split_short_valid, wr_err_valid, rd_err_valid}),
      .err_job({split_short_job, wr_err_job, rd_err_job}),
      .job_busy(job_busy),
      .job_err(job_err)
  );

endmodule
