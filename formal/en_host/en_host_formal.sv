// covers: REQ-HOST-018 REQ-IF-035 REQ-CALL-030
module en_host_formal (
    input logic clk,
    input logic [15:0] s_axil_awaddr,
    input logic s_axil_awvalid,
    input logic [31:0] s_axil_wdata,
    input logic [3:0] s_axil_wstrb,
    input logic s_axil_wvalid,
    input logic s_axil_bready,
    input logic [15:0] s_axil_araddr,
    input logic s_axil_arvalid,
    input logic s_axil_rready,
    input logic [31:0] any_reg_rdata,
    input logic any_reg_err,
    input logic [511:0] any_entry,
    input logic any_rd_err,
    input logic any_wr_err,
    input logic any_stripe,
    input logic [7:0] any_status,
    input logic [15:0] any_job_err
);

  localparam int Queues = 8;
  localparam int Slots = 2;

  logic rst_n;
  logic started;

  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  logic s_axil_awready;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic treg_valid;
  logic treg_write;
  logic [15:0] treg_addr;
  logic [31:0] treg_wdata;
  logic treg_done;
  logic creg_valid;
  logic creg_write;
  logic [15:0] creg_addr;
  logic [31:0] creg_wdata;
  logic creg_done;
  logic job_start_valid;
  logic [3:0] job_start_job;
  logic rd_cmd_valid;
  logic [63:0] rd_cmd_addr;
  logic [23:0] rd_cmd_len;
  logic [3:0] rd_cmd_job;
  logic rd_cmd_tagged;
  logic rd_cmd_eop;
  logic rd_dat_valid;
  logic rd_credit;
  logic adm_valid;
  logic [3:0] adm_job;
  logic [5:0] adm_queue;
  logic [31:0] adm_len;
  logic [63:0] adm_ctime;
  logic [5:0] adm_policy;
  logic [63:0] adm_sgl;
  logic [15:0] adm_sglcnt;
  logic [63:0] adm_rec;
  logic tcpl_valid;
  logic tcpl_ready;
  logic [3:0] tcpl_job;
  logic scpl_valid;
  logic scpl_ready;
  logic [3:0] scpl_job;
  logic gadm_valid;
  logic [3:0] gadm_job;
  logic gcpl_valid;
  logic gcpl_ready;
  logic [3:0] gcpl_job;
  logic jrel_valid;
  logic [3:0] jrel_job;
  logic jrel_abort;
  logic wr_cmd_valid;
  logic [63:0] wr_cmd_addr;
  logic [12:0] wr_cmd_len;
  logic [3:0] wr_cmd_job;
  logic wr_cmd_tagged;
  logic wr_dat_valid;
  logic [255:0] wr_dat_data;
  logic wr_dat_last;
  logic wr_done_valid;

  // environment: memory and units answer at once
  logic [15:0] env_pending;
  logic [15:0] env_stripe;
  logic [15:0] env_tier_pick;
  logic [15:0] env_stripe_pick;
  logic [15:0] env_get;
  logic [15:0] env_get_pick;

  always_ff @(posedge clk) begin
    treg_done <= rst_n && treg_valid;
    creg_done <= rst_n && creg_valid;
    rd_dat_valid <= rst_n && rd_cmd_valid;
    wr_done_valid <= rst_n && wr_cmd_valid;
  end

  always_comb begin
    env_tier_pick   = 16'd0;
    env_stripe_pick = 16'd0;
    env_get_pick    = 16'd0;
    for (int j = 15; j >= 0; j--) begin
      if (env_pending[j] && !env_stripe[j] && !env_get[j]) env_tier_pick = 16'd1 << j;
      if (env_pending[j] && env_stripe[j]) env_stripe_pick = 16'd1 << j;
      if (env_pending[j] && env_get[j]) env_get_pick = 16'd1 << j;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      env_pending <= 16'd0;
      env_stripe  <= 16'd0;
      env_get     <= 16'd0;
    end else begin
      env_pending <= env_pending & ~env_tier_pick & ~env_stripe_pick & ~env_get_pick;
      if (adm_valid) begin
        env_pending[adm_job] <= 1'b1;
        env_stripe[adm_job]  <= any_stripe;
        env_get[adm_job]     <= 1'b0;
      end
      if (gadm_valid) begin
        env_pending[gadm_job] <= 1'b1;
        env_stripe[gadm_job]  <= 1'b0;
        env_get[gadm_job]     <= 1'b1;
      end
    end
  end

  assign tcpl_valid = env_tier_pick != 16'd0;
  assign scpl_valid = env_stripe_pick != 16'd0;
  assign gcpl_valid = env_get_pick != 16'd0;

  always_comb begin
    tcpl_job = 4'd0;
    scpl_job = 4'd0;
    gcpl_job = 4'd0;
    for (int j = 0; j < 16; j++) begin
      if (env_tier_pick[j]) tcpl_job = j[3:0];
      if (env_stripe_pick[j]) scpl_job = j[3:0];
      if (env_get_pick[j]) gcpl_job = j[3:0];
    end
  end

  en_host #(
      .QUEUES(Queues),
      .SLOTS (Slots)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awprot  (3'd0),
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
      .s_axil_arprot  (3'd0),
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
      .treg_rdata     (any_reg_rdata),
      .treg_err       (any_reg_err),
      .creg_valid     (creg_valid),
      .creg_write     (creg_write),
      .creg_addr      (creg_addr),
      .creg_wdata     (creg_wdata),
      .creg_done      (creg_done),
      .creg_rdata     (any_reg_rdata),
      .creg_err       (any_reg_err),
      .job_start_valid(job_start_valid),
      .job_start_job  (job_start_job),
      .rd_cmd_valid   (rd_cmd_valid),
      .rd_cmd_ready   (1'b1),
      .rd_cmd_addr    (rd_cmd_addr),
      .rd_cmd_len     (rd_cmd_len),
      .rd_cmd_job     (rd_cmd_job),
      .rd_cmd_tagged  (rd_cmd_tagged),
      .rd_cmd_eop     (rd_cmd_eop),
      .rd_dat_valid   (rd_dat_valid),
      .rd_dat_data    (any_entry),
      .rd_dat_bytes   (7'd64),
      .rd_dat_eop     (1'b1),
      .rd_dat_err     (any_rd_err),
      .rd_credit      (rd_credit),
      .adm_valid      (adm_valid),
      .adm_ready      (1'b1),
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
      .tcpl_status    (any_status),
      .gadm_valid     (gadm_valid),
      .gadm_ready     (1'b1),
      .gadm_job       (gadm_job),
      .gadm_queue     (),
      .gadm_op        (),
      .gadm_rec       (),
      .gadm_sgl       (),
      .gadm_sglcnt    (),
      .gadm_erase     (),
      .gadm_aux       (),
      .gadm_auxlen    (),
      .gcpl_valid     (gcpl_valid),
      .gcpl_ready     (gcpl_ready),
      .gcpl_job       (gcpl_job),
      .gcpl_status    (any_status),
      .gcpl_tier      (2'd0),
      .gcpl_profile   (3'd0),
      .gcpl_unit      (2'd0),
      .gcpl_pool      (4'd0),
      .gcpl_clen      (32'd0),
      .gcpl_len       (32'd0),
      .gcpl_result    (64'd0),
      .gcpl_rel       (1'b0),
      .scpl_valid     (scpl_valid),
      .scpl_ready     (scpl_ready),
      .scpl_job       (scpl_job),
      .scpl_tier      (2'd0),
      .scpl_profile   (3'd0),
      .scpl_unit      (2'd0),
      .scpl_pool      (4'd0),
      .scpl_k         (5'd1),
      .scpl_m         (3'd0),
      .scpl_clen      (32'd64),
      .job_busy       (16'd0),
      .job_err        (any_job_err),
      .hfc_busy       (4'd0),
      .hfd_busy       (3'd0),
      .jrel_valid     (jrel_valid),
      .jrel_job       (jrel_job),
      .jrel_abort     (jrel_abort),
      .wr_cmd_valid   (wr_cmd_valid),
      .wr_cmd_ready   (1'b1),
      .wr_cmd_addr    (wr_cmd_addr),
      .wr_cmd_len     (wr_cmd_len),
      .wr_cmd_job     (wr_cmd_job),
      .wr_cmd_tagged  (wr_cmd_tagged),
      .wr_dat_valid   (wr_dat_valid),
      .wr_dat_ready   (1'b1),
      .wr_dat_data    (wr_dat_data),
      .wr_dat_last    (wr_dat_last),
      .wr_done_valid  (wr_done_valid),
      .wr_done_err    (any_wr_err)
  );

endmodule

// drained queue 0 empties within the bound
module en_host_drain_prop #(
    parameter int BOUND = 28
) (
    input logic clk,
    input logic rst_n,
    input logic drain,
    input logic enable,
    input logic [4:0] inflight
);

  logic [7:0] drain_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) drain_count <= 8'd0;
    else if ((drain || !enable) && inflight != 5'd0) drain_count <= drain_count + 8'd1;
    else drain_count <= 8'd0;
  end

  always_comb begin
    if (rst_n) p_drain_bound : assert (drain_count < BOUND);
  end

endmodule

bind en_host en_host_drain_prop u_drain_prop (
    .clk     (clk),
    .rst_n   (rst_n),
    .drain   (cfg_q_drain[0]),
    .enable  (cfg_q_enable[0]),
    .inflight(sts_q_inflight[4:0])
);
