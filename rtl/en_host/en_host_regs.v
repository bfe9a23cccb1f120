module en_host_regs #(
    parameter integer QUEUES = 64
) (
    input wire clk,
    input wire rst_n,

    // axi4-lite subordinate
    input  wire [15:0] s_axil_awaddr,
    // verilator lint_off UNUSEDSIGNAL
    // protection is ignored and bits 1:0 of the addresses too
    input  wire [ 2:0] s_axil_awprot,
    // verilator lint_on UNUSEDSIGNAL
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output reg  [ 1:0] s_axil_bresp,
    output reg         s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [15:0] s_axil_araddr,
    // verilator lint_off UNUSEDSIGNAL
    input  wire [ 2:0] s_axil_arprot,
    // verilator lint_on UNUSEDSIGNAL
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output reg  [31:0] s_axil_rdata,
    output reg  [ 1:0] s_axil_rresp,
    output reg         s_axil_rvalid,
    input  wire        s_axil_rready,

    // forwarded accesses
    output reg         treg_valid,
    output reg         treg_write,
    output reg  [15:0] treg_addr,
    output reg  [31:0] treg_wdata,
    input  wire        treg_done,
    input  wire [31:0] treg_rdata,
    input  wire        treg_err,
    output reg         creg_valid,
    output reg         creg_write,
    output reg  [15:0] creg_addr,
    output reg  [31:0] creg_wdata,
    input  wire        creg_done,
    input  wire [31:0] creg_rdata,
    input  wire        creg_err,

    // queue configuration
    output reg                  cfg_enable,
    output wire [   QUEUES-1:0] cfg_q_enable,
    output wire [   QUEUES-1:0] cfg_q_drain,
    output wire [ QUEUES*8-1:0] cfg_q_weight,
    output wire [ QUEUES*4-1:0] cfg_q_size,
    output wire [QUEUES*12-1:0] cfg_q_sq_tail,
    output wire [QUEUES*12-1:0] cfg_q_cq_head,
    output wire [ QUEUES*8-1:0] cfg_q_coal_count,
    output reg  [   QUEUES-1:0] cfg_q_reset,
    output reg  [   QUEUES-1:0] cfg_q_rerr_clear,
    output reg                  cfg_msi_error_clear,

    // queue and block status
    input wire [QUEUES*12-1:0] sts_q_sq_head,
    input wire [QUEUES*12-1:0] sts_q_cq_tail,
    input wire [   QUEUES-1:0] sts_q_rerr,
    input wire [QUEUES*16-1:0] sts_q_lost,
    input wire [ QUEUES*5-1:0] sts_q_inflight,
    input wire [   QUEUES-1:0] sts_q_pending,
    input wire [   QUEUES-1:0] sts_q_fetching,
    input wire [          4:0] sts_jobs,
    input wire                 sts_msi_error,
    input wire [          6:0] sts_arc_busy,

    // queue context
    output wire        ctx_rd_req,
    output wire [ 5:0] ctx_rd_queue,
    input  wire        ctx_rd_grant,
    output wire        ctx_wr_valid,
    output wire [ 5:0] ctx_wr_queue,
    output reg  [57:0] ctx_wr_sq_base,
    output reg  [58:0] ctx_wr_cq_base,
    output reg  [61:0] ctx_wr_msi_addr,
    output reg  [31:0] ctx_wr_msi_data,
    output reg  [23:0] ctx_wr_coal_time,
    input  wire [57:0] ctx_sq_base,
    input  wire [58:0] ctx_cq_base,
    input  wire [61:0] ctx_msi_addr,
    input  wire [31:0] ctx_msi_data,
    input  wire [23:0] ctx_coal_time
);

  // verilator lint_off UNUSEDPARAM
  // the shared constants file defines far more names than one unit uses
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [2:0] REGION_NONE = 3'd0;
  localparam [2:0] REGION_GLOBAL = 3'd1;
  localparam [2:0] REGION_QUEUE = 3'd2;
  localparam [2:0] REGION_TIER = 3'd3;
  localparam [2:0] REGION_RS = 3'd4;

  localparam [1:0] ACC_IDLE = 2'd0;
  localparam [1:0] ACC_DECODE = 2'd1;
  localparam [1:0] ACC_APPLY = 2'd2;
  localparam [1:0] ACC_FORWARD = 2'd3;

  localparam [3:0] SIZE_MIN = 4'd2;
  localparam [3:0] SIZE_MAX = 4'd12;

  // queue registers read every cycle, the others are in the context memory
  reg  [ 3:0] q_size              [0:QUEUES-1];
  reg         q_enable            [0:QUEUES-1];
  reg         q_drain             [0:QUEUES-1];
  reg  [ 7:0] q_weight            [0:QUEUES-1];
  reg  [11:0] q_sq_tail           [0:QUEUES-1];
  reg  [11:0] q_cq_head           [0:QUEUES-1];
  reg  [ 7:0] q_coal_count        [0:QUEUES-1];

  // axi-lite capture
  reg         aw_full;
  // verilator lint_off UNUSEDSIGNAL
  reg  [15:0] aw_addr;
  reg  [15:0] ar_addr;
  // verilator lint_on UNUSEDSIGNAL
  reg         w_full;
  reg  [31:0] w_data;
  reg  [ 3:0] w_strb;
  reg         ar_full;
  reg         write_busy;
  reg         read_busy;

  // access pipeline
  reg  [ 1:0] acc_state;
  reg         acc_write_s1;
  reg  [15:0] acc_addr_s1;
  reg  [31:0] acc_wdata_s1;
  reg         acc_strb_ok_s1;
  reg  [ 2:0] acc_region_s2;
  reg         acc_write_s2;
  reg  [ 5:0] acc_offset_s2;
  reg  [ 5:0] acc_queue_s2;
  reg  [31:0] acc_wdata_s2;
  reg         acc_strb_ok_s2;
  reg  [31:0] acc_global_rdata_s2;
  reg         acc_global_ok_s2;
  reg         acc_global_ro_s2;
  reg  [ 6:0] arc_busy_r;

  // selected queue fields
  reg  [ 3:0] sel_size_s2;
  reg         sel_enable_s2;
  reg         sel_drain_s2;
  reg  [ 7:0] sel_weight_s2;
  reg  [11:0] sel_sq_tail_s2;
  reg  [11:0] sel_sq_head_s2;
  reg  [11:0] sel_cq_head_s2;
  reg  [11:0] sel_cq_tail_s2;
  reg  [ 7:0] sel_coal_count_s2;
  reg         sel_rerr_s2;
  reg  [15:0] sel_lost_s2;
  reg  [ 4:0] sel_inflight_s2;
  reg         sel_pending_s2;
  reg         sel_fetching_s2;

  wire        take_write;
  wire        take_read;
  wire [ 5:0] acc_queue_s1;
  wire [ 5:0] acc_offset_s1;
  reg  [ 2:0] acc_region_s1;
  wire        forward_s1;
  wire        local_go_s1;
  wire        ctx_field_s2;

  // queue read and write checks
  reg  [31:0] q_rdata;
  reg         q_mapped;
  reg         q_writable;
  reg         q_refused;
  reg  [11:0] size_mask;
  reg         respond_err;
  reg  [31:0] respond_data;
  wire        any_inflight;

  assign s_axil_awready = rst_n && !aw_full && !write_busy;
  assign s_axil_wready = rst_n && !w_full && !write_busy;
  assign s_axil_arready = rst_n && !ar_full && !read_busy;

  assign take_write = (acc_state == ACC_IDLE) && aw_full && w_full;
  assign take_read = (acc_state == ACC_IDLE) && ar_full && !take_write;

  // capture of address and data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_full    <= 1'b0;
      w_full     <= 1'b0;
      ar_full    <= 1'b0;
      write_busy <= 1'b0;
      read_busy  <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) aw_full <= 1'b1;
      else if (take_write) aw_full <= 1'b0;

      if (s_axil_wvalid && s_axil_wready) w_full <= 1'b1;
      else if (take_write) w_full <= 1'b0;

      if (s_axil_arvalid && s_axil_arready) ar_full <= 1'b1;
      else if (take_read) ar_full <= 1'b0;

      if (take_write) write_busy <= 1'b1;
      else if (s_axil_bvalid && s_axil_bready) write_busy <= 1'b0;

      if (take_read) read_busy <= 1'b1;
      else if (s_axil_rvalid && s_axil_rready) read_busy <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) aw_addr <= s_axil_awaddr;
    if (s_axil_wvalid && s_axil_wready) begin
      w_data <= s_axil_wdata;
      w_strb <= s_axil_wstrb;
    end
    if (s_axil_arvalid && s_axil_arready) ar_addr <= s_axil_araddr;
  end

  // the archive coders can be placed far from here, so their activity gets a flop of its own
  // and the read mux starts from it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) arc_busy_r <= 7'd0;
    else arc_busy_r <= sts_arc_busy;
  end

  // access sequencer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_state <= ACC_IDLE;
    end else begin
      case (acc_state)
        ACC_IDLE: if (take_write || take_read) acc_state <= ACC_DECODE;
        ACC_DECODE:
        if (forward_s1) acc_state <= ACC_FORWARD;
        else if (local_go_s1) acc_state <= ACC_APPLY;
        ACC_APPLY: acc_state <= ACC_IDLE;
        default: if (treg_done || creg_done) acc_state <= ACC_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (take_write) begin
      acc_write_s1   <= 1'b1;
      acc_addr_s1    <= {aw_addr[15:2], 2'b00};
      acc_wdata_s1   <= w_data;
      acc_strb_ok_s1 <= (w_strb == 4'hF);
    end else if (take_read) begin
      acc_write_s1   <= 1'b0;
      acc_addr_s1    <= {ar_addr[15:2], 2'b00};
      acc_wdata_s1   <= 32'd0;
      acc_strb_ok_s1 <= 1'b1;
    end
  end

  // address decode
  assign acc_queue_s1  = acc_addr_s1[11:6];
  assign acc_offset_s1 = acc_addr_s1[5:0];

  always @(*) begin
    acc_region_s1 = REGION_NONE;
    if (acc_addr_s1 < 16'h0100) begin
      if (acc_addr_s1 >= EN_R_CLK_LO && acc_addr_s1 <= EN_R_CLK_INC) acc_region_s1 = REGION_TIER;
      else acc_region_s1 = REGION_GLOBAL;
    end else if (acc_addr_s1[15:12] == 4'h1) begin
      if ({26'd0, acc_queue_s1} < QUEUES) acc_region_s1 = REGION_QUEUE;
    end else if (acc_addr_s1 >= EN_R_TIER_LO && acc_addr_s1 <= EN_R_TIER_HI) begin
      acc_region_s1 = REGION_TIER;
    end else if (acc_addr_s1 >= EN_R_RS_LO && acc_addr_s1 <= EN_R_RS_HI) begin
      acc_region_s1 = REGION_RS;
    end
  end

  // a refused strobe never reaches the owner of the register
  assign forward_s1 = (acc_region_s1 == REGION_TIER || acc_region_s1 == REGION_RS) &&
      !(acc_write_s1 && !acc_strb_ok_s1);

  // a local access waits in decode for the context read of its queue
  assign ctx_rd_req = acc_state == ACC_DECODE && acc_region_s1 == REGION_QUEUE;
  assign ctx_rd_queue = acc_queue_s1;
  assign local_go_s1 = acc_region_s1 != REGION_QUEUE || ctx_rd_grant;

  always @(posedge clk) begin
    if (acc_state == ACC_DECODE) begin
      acc_region_s2 <= forward_s1 || acc_strb_ok_s1 || !acc_write_s1 ? acc_region_s1 : REGION_NONE;
      acc_write_s2 <= acc_write_s1;
      acc_offset_s2 <= acc_offset_s1;
      acc_queue_s2 <= acc_queue_s1;
      acc_wdata_s2 <= acc_wdata_s1;
      acc_strb_ok_s2 <= acc_strb_ok_s1;

      // global page read word
      acc_global_ok_s2 <= 1'b1;
      acc_global_ro_s2 <= 1'b0;
      case (acc_addr_s1[7:0])
        EN_R_VERSION[7:0]: begin
          acc_global_rdata_s2 <= EN_VERSION;
          acc_global_ro_s2    <= 1'b1;
        end
        EN_R_CTRL[7:0]: acc_global_rdata_s2 <= {31'd0, cfg_enable};
        EN_R_STATUS[7:0]:
        acc_global_rdata_s2 <= {
          30'd0,
          sts_jobs == 5'd0 && sts_q_pending == {QUEUES{1'b0}} && sts_q_fetching == {QUEUES{1'b0}},
          sts_msi_error
        };
        EN_R_JOBS[7:0]: begin
          acc_global_rdata_s2 <= {27'd0, sts_jobs};
          acc_global_ro_s2    <= 1'b1;
        end
        EN_R_ARC_BUSY[7:0]: begin
          acc_global_rdata_s2 <= {25'd0, arc_busy_r};
          acc_global_ro_s2    <= 1'b1;
        end
        default: begin
          acc_global_rdata_s2 <= 32'd0;
          acc_global_ok_s2    <= 1'b0;
        end
      endcase

      // queue select, first read stage
      sel_size_s2       <= q_size[acc_queue_s1];
      sel_enable_s2     <= q_enable[acc_queue_s1];
      sel_drain_s2      <= q_drain[acc_queue_s1];
      sel_weight_s2     <= q_weight[acc_queue_s1];
      sel_sq_tail_s2    <= q_sq_tail[acc_queue_s1];
      sel_cq_head_s2    <= q_cq_head[acc_queue_s1];
      sel_coal_count_s2 <= q_coal_count[acc_queue_s1];
      sel_sq_head_s2    <= sts_q_sq_head[acc_queue_s1*12+:12];
      sel_cq_tail_s2    <= sts_q_cq_tail[acc_queue_s1*12+:12];
      sel_rerr_s2       <= sts_q_rerr[acc_queue_s1];
      sel_lost_s2       <= sts_q_lost[acc_queue_s1*16+:16];
      sel_inflight_s2   <= sts_q_inflight[acc_queue_s1*5+:5];
      sel_pending_s2    <= sts_q_pending[acc_queue_s1];
      sel_fetching_s2   <= sts_q_fetching[acc_queue_s1];
    end
  end

  // queue read word and write checks, a fetch counting before its slot reaches the job count
  assign any_inflight = sel_inflight_s2 != 5'd0 || sel_fetching_s2;

  always @(*) begin
    size_mask = ~(12'hFFF << sel_size_s2);
  end

  always @(*) begin
    q_rdata    = 32'd0;
    q_mapped   = 1'b1;
    q_writable = 1'b1;
    q_refused  = 1'b0;
    case (acc_offset_s2)
      EN_RQ_SQ_LO: begin
        q_rdata   = {ctx_sq_base[25:0], 6'd0};
        q_refused = sel_enable_s2 || any_inflight;
      end
      EN_RQ_SQ_HI: begin
        q_rdata   = ctx_sq_base[57:26];
        q_refused = sel_enable_s2 || any_inflight;
      end
      EN_RQ_CQ_LO: begin
        q_rdata   = {ctx_cq_base[26:0], 5'd0};
        q_refused = sel_enable_s2 || any_inflight;
      end
      EN_RQ_CQ_HI: begin
        q_rdata   = ctx_cq_base[58:27];
        q_refused = sel_enable_s2 || any_inflight;
      end
      EN_RQ_SIZE: begin
        q_rdata = {28'd0, sel_size_s2};
        q_refused = sel_enable_s2 || any_inflight || acc_wdata_s2[31:4] != 28'd0 ||
            acc_wdata_s2[3:0] < SIZE_MIN || acc_wdata_s2[3:0] > SIZE_MAX;
      end
      EN_RQ_CTRL: q_rdata = {16'd0, sel_weight_s2, 6'd0, sel_drain_s2, sel_enable_s2};
      EN_RQ_SQ_TAIL: begin
        q_rdata   = {20'd0, sel_sq_tail_s2};
        q_refused = acc_wdata_s2[31:12] != 20'd0 || (acc_wdata_s2[11:0] & ~size_mask) != 12'd0;
      end
      EN_RQ_SQ_HEAD: begin
        q_rdata    = {20'd0, sel_sq_head_s2};
        q_writable = 1'b0;
      end
      EN_RQ_CQ_HEAD: begin
        q_rdata   = {20'd0, sel_cq_head_s2};
        q_refused = acc_wdata_s2[31:12] != 20'd0 || (acc_wdata_s2[11:0] & ~size_mask) != 12'd0;
      end
      EN_RQ_CQ_TAIL: begin
        q_rdata    = {20'd0, sel_cq_tail_s2};
        q_writable = 1'b0;
      end
      EN_RQ_MSI_LO: q_rdata = {ctx_msi_addr[29:0], 2'd0};
      EN_RQ_MSI_HI: q_rdata = ctx_msi_addr[61:30];
      EN_RQ_MSI_DATA: q_rdata = ctx_msi_data;
      EN_RQ_COAL: q_rdata = {ctx_coal_time, sel_coal_count_s2};
      EN_RQ_STATUS:
      q_rdata = {
        sel_lost_s2,
        3'd0,
        sel_inflight_s2,
        5'd0,
        (sel_drain_s2 || !sel_enable_s2) && !any_inflight,
        !any_inflight && !sel_pending_s2,
        sel_rerr_s2
      };
      default: begin
        q_mapped   = 1'b0;
        q_writable = 1'b0;
      end
    endcase
  end

  // response of a local access
  always @(*) begin
    respond_data = 32'd0;
    respond_err  = 1'b1;
    if (acc_region_s2 == REGION_GLOBAL) begin
      respond_data = acc_global_ok_s2 ? acc_global_rdata_s2 : 32'd0;
      respond_err  = !acc_global_ok_s2 || (acc_write_s2 && (acc_global_ro_s2 || !acc_strb_ok_s2));
    end else if (acc_region_s2 == REGION_QUEUE) begin
      respond_data = q_mapped ? q_rdata : 32'd0;
      respond_err  = !q_mapped || (acc_write_s2 && (!q_writable || q_refused || !acc_strb_ok_s2));
    end
  end

  // global writes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_enable          <= 1'b0;
      cfg_msi_error_clear <= 1'b0;
    end else begin
      cfg_msi_error_clear <= 1'b0;
      if (acc_state == ACC_APPLY && acc_write_s2 && !respond_err &&
          acc_region_s2 == REGION_GLOBAL) begin
        if (acc_offset_s2 == EN_R_CTRL[5:0]) cfg_enable <= acc_wdata_s2[0];
        if (acc_offset_s2 == EN_R_STATUS[5:0]) cfg_msi_error_clear <= acc_wdata_s2[0];
      end
    end
  end

  // queue writes
  genvar q;
  generate
    for (q = 0; q < QUEUES; q = q + 1) begin : g_queue
      wire hit = acc_state == ACC_APPLY && acc_write_s2 && !respond_err &&
          acc_region_s2 == REGION_QUEUE && acc_queue_s2 == q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          q_size[q]           <= 4'd0;
          q_enable[q]         <= 1'b0;
          q_drain[q]          <= 1'b0;
          q_weight[q]         <= 8'd0;
          q_sq_tail[q]        <= 12'd0;
          q_cq_head[q]        <= 12'd0;
          q_coal_count[q]     <= 8'd0;
          cfg_q_reset[q]      <= 1'b0;
          cfg_q_rerr_clear[q] <= 1'b0;
        end else begin
          cfg_q_reset[q]      <= 1'b0;
          cfg_q_rerr_clear[q] <= 1'b0;
          if (hit) begin
            case (acc_offset_s2)
              EN_RQ_SIZE: begin
                // a new ring starts from index zero
                q_size[q]      <= acc_wdata_s2[3:0];
                q_sq_tail[q]   <= 12'd0;
                q_cq_head[q]   <= 12'd0;
                cfg_q_reset[q] <= 1'b1;
              end
              EN_RQ_CTRL: begin
                q_enable[q] <= acc_wdata_s2[0];
                q_drain[q]  <= acc_wdata_s2[1];
                q_weight[q] <= acc_wdata_s2[15:8];
              end
              EN_RQ_SQ_TAIL: q_sq_tail[q] <= acc_wdata_s2[11:0];
              EN_RQ_CQ_HEAD: q_cq_head[q] <= acc_wdata_s2[11:0];
              EN_RQ_COAL:    q_coal_count[q] <= acc_wdata_s2[7:0];
              EN_RQ_STATUS:  cfg_q_rerr_clear[q] <= acc_wdata_s2[0];
              default:       ;
            endcase
          end
        end
      end

      assign cfg_q_enable[q]          = q_enable[q];
      assign cfg_q_drain[q]           = q_drain[q];
      assign cfg_q_weight[q*8+:8]     = q_weight[q];
      assign cfg_q_size[q*4+:4]       = q_size[q];
      assign cfg_q_sq_tail[q*12+:12]  = q_sq_tail[q];
      assign cfg_q_cq_head[q*12+:12]  = q_cq_head[q];
      assign cfg_q_coal_count[q*8+:8] = q_coal_count[q];
    end
  endgenerate

  // context writes, the word read in decode with the written field replaced
  assign ctx_field_s2 = acc_offset_s2 == EN_RQ_SQ_LO || acc_offset_s2 == EN_RQ_SQ_HI ||
      acc_offset_s2 == EN_RQ_CQ_LO || acc_offset_s2 == EN_RQ_CQ_HI ||
      acc_offset_s2 == EN_RQ_MSI_LO || acc_offset_s2 == EN_RQ_MSI_HI ||
      acc_offset_s2 == EN_RQ_MSI_DATA || acc_offset_s2 == EN_RQ_COAL;
  assign ctx_wr_valid = acc_state == ACC_APPLY && acc_write_s2 && !respond_err &&
      acc_region_s2 == REGION_QUEUE && ctx_field_s2;
  assign ctx_wr_queue = acc_queue_s2;

  always @(*) begin
    ctx_wr_sq_base   = ctx_sq_base;
    ctx_wr_cq_base   = ctx_cq_base;
    ctx_wr_msi_addr  = ctx_msi_addr;
    ctx_wr_msi_data  = ctx_msi_data;
    ctx_wr_coal_time = ctx_coal_time;
    case (acc_offset_s2)
      EN_RQ_SQ_LO:    ctx_wr_sq_base[25:0] = acc_wdata_s2[31:6];
      EN_RQ_SQ_HI:    ctx_wr_sq_base[57:26] = acc_wdata_s2;
      EN_RQ_CQ_LO:    ctx_wr_cq_base[26:0] = acc_wdata_s2[31:5];
      EN_RQ_CQ_HI:    ctx_wr_cq_base[58:27] = acc_wdata_s2;
      EN_RQ_MSI_LO:   ctx_wr_msi_addr[29:0] = acc_wdata_s2[31:2];
      EN_RQ_MSI_HI:   ctx_wr_msi_addr[61:30] = acc_wdata_s2;
      EN_RQ_MSI_DATA: ctx_wr_msi_data = acc_wdata_s2;
      EN_RQ_COAL:     ctx_wr_coal_time = acc_wdata_s2[31:8];
      default:        ;
    endcase
  end

  // forwarded accesses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      treg_valid <= 1'b0;
      creg_valid <= 1'b0;
    end else begin
      treg_valid <= acc_state == ACC_DECODE && forward_s1 && acc_region_s1 == REGION_TIER;
      creg_valid <= acc_state == ACC_DECODE && forward_s1 && acc_region_s1 == REGION_RS;
    end
  end

  always @(posedge clk) begin
    treg_write <= acc_write_s1;
    treg_addr  <= acc_addr_s1;
    treg_wdata <= acc_wdata_s1;
    creg_write <= acc_write_s1;
    creg_addr  <= acc_addr_s1;
    creg_wdata <= acc_wdata_s1;
  end

  // responses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axil_bvalid <= 1'b0;
      s_axil_rvalid <= 1'b0;
      s_axil_bresp  <= EN_RESP_OKAY;
      s_axil_rresp  <= EN_RESP_OKAY;
      s_axil_rdata  <= 32'd0;
    end else begin
      if (s_axil_bvalid && s_axil_bready) s_axil_bvalid <= 1'b0;
      if (s_axil_rvalid && s_axil_rready) s_axil_rvalid <= 1'b0;

      if (acc_state == ACC_APPLY) begin
        if (acc_write_s2) begin
          s_axil_bvalid <= 1'b1;
          s_axil_bresp  <= respond_err ? EN_RESP_SLVERR : EN_RESP_OKAY;
        end else begin
          s_axil_rvalid <= 1'b1;
          s_axil_rresp  <= respond_err ? EN_RESP_SLVERR : EN_RESP_OKAY;
          s_axil_rdata  <= respond_data;
        end
      end else if (acc_state == ACC_FORWARD && (treg_done || creg_done)) begin
        if (acc_write_s2) begin
          s_axil_bvalid <= 1'b1;
          s_axil_bresp  <= (treg_done ? treg_err : creg_err) ? EN_RESP_SLVERR : EN_RESP_OKAY;
        end else begin
          s_axil_rvalid <= 1'b1;
          s_axil_rresp  <= (treg_done ? treg_err : creg_err) ? EN_RESP_SLVERR : EN_RESP_OKAY;
          s_axil_rdata  <= treg_done ? treg_rdata : creg_rdata;
        end
      end
    end
  end

endmodule
