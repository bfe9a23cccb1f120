module en_dma_chk #(
    parameter int                             RD_CLIENTS = 6,
    parameter int                             WR_CLIENTS = 3,
    parameter int                             CREDIT_W   = 8,
    parameter logic [RD_CLIENTS*CREDIT_W-1:0] RD_CREDITS = '0
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [    RD_CLIENTS-1:0] rd_cmd_valid,
    input logic [    RD_CLIENTS-1:0] rd_cmd_ready,
    input logic [ RD_CLIENTS*64-1:0] rd_cmd_addr,
    input logic [ RD_CLIENTS*24-1:0] rd_cmd_len,
    input logic [  RD_CLIENTS*4-1:0] rd_cmd_job,
    input logic [    RD_CLIENTS-1:0] rd_cmd_tagged,
    input logic [    RD_CLIENTS-1:0] rd_cmd_eop,
    input logic [    RD_CLIENTS-1:0] rd_dat_valid,
    input logic [  RD_CLIENTS*7-1:0] rd_dat_bytes,
    input logic [    RD_CLIENTS-1:0] rd_dat_eop,
    input logic [    RD_CLIENTS-1:0] rd_credit,
    input logic [    WR_CLIENTS-1:0] wr_cmd_valid,
    input logic [    WR_CLIENTS-1:0] wr_cmd_ready,
    input logic [ WR_CLIENTS*64-1:0] wr_cmd_addr,
    input logic [ WR_CLIENTS*13-1:0] wr_cmd_len,
    input logic [  WR_CLIENTS*4-1:0] wr_cmd_job,
    input logic [    WR_CLIENTS-1:0] wr_cmd_tagged,
    input logic [    WR_CLIENTS-1:0] wr_dat_valid,
    input logic [    WR_CLIENTS-1:0] wr_dat_ready,
    input logic [WR_CLIENTS*256-1:0] wr_dat_data,
    input logic [    WR_CLIENTS-1:0] wr_dat_last,
    input logic [    WR_CLIENTS-1:0] wr_done_valid,
    input logic [               1:0] sgl_cmd_valid,
    input logic [               1:0] sgl_cmd_ready,
    input logic [             127:0] sgl_cmd_addr,
    input logic [              31:0] sgl_cmd_cnt,
    input logic [               7:0] sgl_cmd_job,
    input logic [               1:0] sgl_seg_valid,
    input logic [               1:0] sgl_seg_ready,
    input logic [             127:0] sgl_seg_addr,
    input logic [              63:0] sgl_seg_len,
    input logic [               1:0] sgl_seg_last,
    input logic [               1:0] sgl_seg_err,
    input logic [              15:0] job_busy,
    input logic [               3:0] m_axi_awid,
    input logic [              63:0] m_axi_awaddr,
    input logic [               7:0] m_axi_awlen,
    input logic [               2:0] m_axi_awsize,
    input logic [               1:0] m_axi_awburst,
    input logic                      m_axi_awvalid,
    input logic                      m_axi_awready,
    input logic [             511:0] m_axi_wdata,
    input logic [              63:0] m_axi_wstrb,
    input logic                      m_axi_wlast,
    input logic                      m_axi_wvalid,
    input logic                      m_axi_wready,
    input logic                      m_axi_bvalid,
    input logic                      m_axi_bready,
    input logic [               3:0] m_axi_arid,
    input logic [              63:0] m_axi_araddr,
    input logic [               7:0] m_axi_arlen,
    input logic [               2:0] m_axi_arsize,
    input logic [               1:0] m_axi_arburst,
    input logic                      m_axi_arvalid,
    input logic                      m_axi_arready,
    input logic [               3:0] m_axi_rid,
    input logic                      m_axi_rlast,
    input logic                      m_axi_rvalid,
    input logic                      m_axi_rready,
    input logic                      skid_overrun
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // manager handshakes
  a_ar_hold :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen}
  ));
  a_aw_hold :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen}
  ));
  a_w_hold :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  // burst shape
  a_ar_shape :
  assert property (m_axi_arvalid |-> m_axi_arlen <= 8'd15 && m_axi_arsize == 3'd6 &&
                   m_axi_arburst == 2'b01 && m_axi_araddr[5:0] == 6'd0 &&
                   ({1'b0, m_axi_araddr[11:6]} + m_axi_arlen[3:0]) <= 7'd63);
  a_aw_shape :
  assert property (m_axi_awvalid |-> m_axi_awlen <= 8'd15 && m_axi_awsize == 3'd6 &&
                   m_axi_awburst == 2'b01 && m_axi_awaddr[5:0] == 6'd0 &&
                   ({1'b0, m_axi_awaddr[11:6]} + m_axi_awlen[3:0]) <= 7'd63);

  // responses are never refused
  a_rready :
  assert property ($past(rst_n) |-> m_axi_rready);
  a_bready :
  assert property ($past(rst_n) |-> m_axi_bready);

  // outstanding bursts and w order
  int reads_open;
  int writes_open;
  int aw_ahead;
  int w_beat;
  int aw_len[$];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open  <= 0;
      writes_open <= 0;
      aw_len.delete();
      w_beat <= 0;
    end else begin
      reads_open <= reads_open + (m_axi_arvalid && m_axi_arready) -
          (m_axi_rvalid && m_axi_rready && m_axi_rlast);
      writes_open <= writes_open + (m_axi_awvalid && m_axi_awready) - (m_axi_bvalid && m_axi_bready);
      if (m_axi_awvalid && m_axi_awready) aw_len.push_back(m_axi_awlen);
      if (m_axi_wvalid && m_axi_wready) begin
        if (m_axi_wlast) begin
          w_beat <= 0;
          void'(aw_len.pop_front());
        end else begin
          w_beat <= w_beat + 1;
        end
      end
    end
  end
  assign aw_ahead = aw_len.size() + (m_axi_awvalid && m_axi_awready);

  a_reads_open :
  assert property (reads_open <= 64);
  a_writes_open :
  assert property (writes_open <= 64);
  a_w_after_aw :
  assert property (m_axi_wvalid |-> aw_ahead != 0);
  a_wlast :
  assert property (m_axi_wvalid && aw_len.size() != 0 |-> m_axi_wlast == (w_beat == aw_len[0]));

  // the packer never has a third beat for one client in a cycle
  a_skid :
  assert property (!skid_overrun);

  // client streams
  for (genvar c = 0; c < RD_CLIENTS; c++) begin : g_rd
    int held;
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) held <= 0;
      else held <= held + rd_dat_valid[c] - rd_credit[c];
    end
    a_credit :
    assert property (held <= int'(RD_CREDITS[c*CREDIT_W+:CREDIT_W]));
    a_cmd_hold :
    assert property (rd_cmd_valid[c] && !rd_cmd_ready[c] |=> rd_cmd_valid[c] && $stable(
        {rd_cmd_addr[c*64+:64], rd_cmd_len[c*24+:24], rd_cmd_job[c*4+:4], rd_cmd_tagged[c],
         rd_cmd_eop[c]}
    ));
    a_cmd_len :
    assert property (rd_cmd_valid[c] |-> rd_cmd_len[c*24+:24] != 0);
    a_dat_bytes :
    assert property (rd_dat_valid[c] |-> rd_dat_bytes[c*7+:7] != 0 && rd_dat_bytes[c*7+:7] <= 64 &&
                     (rd_dat_eop[c] || rd_dat_bytes[c*7+:7] == 64));
    a_busy_rd :
    assert property (rd_cmd_valid[c] && rd_cmd_ready[c] && rd_cmd_tagged[c] |=> job_busy[$past(
        rd_cmd_job[c*4+:4]
    )]);
  end

  for (genvar c = 0; c < WR_CLIENTS; c++) begin : g_wr
    int words[$];
    int word;
    int open;
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        words.delete();
        word <= 0;
        open <= 0;
      end else begin
        if (wr_cmd_valid[c] && wr_cmd_ready[c]) words.push_back((wr_cmd_len[c*13+:13] + 31) / 32);
        if (wr_dat_valid[c] && wr_dat_ready[c]) begin
          if (wr_dat_last[c]) begin
            word <= 0;
            void'(words.pop_front());
          end else begin
            word <= word + 1;
          end
        end
        open <= open + (wr_cmd_valid[c] && wr_cmd_ready[c]) - wr_done_valid[c];
      end
    end
    a_cmd_hold :
    assert property (wr_cmd_valid[c] && !wr_cmd_ready[c] |=> wr_cmd_valid[c] && $stable(
        {wr_cmd_addr[c*64+:64], wr_cmd_len[c*13+:13], wr_cmd_job[c*4+:4], wr_cmd_tagged[c]}
    ));
    a_cmd_shape :
    assert property (wr_cmd_valid[c] |-> wr_cmd_len[c*13+:13] != 0 &&
                     wr_cmd_len[c*13+:13] <= 13'd4096 &&
                     ((wr_cmd_len[c*13+:13] <= 13'd32) ?
                      ({1'b0, wr_cmd_addr[c*64+:6]} + wr_cmd_len[c*13+:7]) <= 7'd64 :
                      wr_cmd_addr[c*64+:6] == 6'd0));
    a_dat_hold :
    assert property (wr_dat_valid[c] && !wr_dat_ready[c] |=> wr_dat_valid[c] && $stable(
        {wr_dat_data[c*256+:256], wr_dat_last[c]}
    ));
    a_dat_last :
    assert property (wr_dat_valid[c] && wr_dat_ready[c] && words.size() != 0 |->
                     wr_dat_last[c] == (word == words[0] - 1));
    a_done_order :
    assert property (wr_done_valid[c] |-> open > 0);
    a_busy_wr :
    assert property (wr_cmd_valid[c] && wr_cmd_ready[c] && wr_cmd_tagged[c] |=> job_busy[$past(
        wr_cmd_job[c*4+:4]
    )]);
  end

  // walker ports
  for (genvar p = 0; p < 2; p++) begin : g_sgl
    a_sgl_cmd_hold :
    assert property (sgl_cmd_valid[p] && !sgl_cmd_ready[p] |=> sgl_cmd_valid[p] && $stable(
        {sgl_cmd_addr[p*64+:64], sgl_cmd_cnt[p*16+:16], sgl_cmd_job[p*4+:4]}
    ));
    a_sgl_cmd_shape :
    assert property (sgl_cmd_valid[p] |-> sgl_cmd_cnt[p*16+:16] != 0 &&
        sgl_cmd_addr[p*64+:4] == 4'd0);
    a_sgl_seg_hold :
    assert property (sgl_seg_valid[p] && !sgl_seg_ready[p] |=> sgl_seg_valid[p] && $stable(
        {sgl_seg_addr[p*64+:64], sgl_seg_len[p*32+:32], sgl_seg_last[p], sgl_seg_err[p]}
    ));
    a_sgl_err_last :
    assert property (sgl_seg_valid[p] && sgl_seg_err[p] |-> sgl_seg_last[p]);
    a_busy_sgl :
    assert property (sgl_cmd_valid[p] && sgl_cmd_ready[p] |=> job_busy[$past(
        sgl_cmd_job[p*4+:4]
    )]);
  end

endmodule

bind en_dma en_dma_chk #(
    .RD_CLIENTS(RD_CLIENTS),
    .WR_CLIENTS(WR_CLIENTS),
    .CREDIT_W  (CREDIT_W),
    .RD_CREDITS(RD_CREDITS)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .rd_cmd_valid (rd_cmd_valid),
    .rd_cmd_ready (rd_cmd_ready),
    .rd_cmd_addr  (rd_cmd_addr),
    .rd_cmd_len   (rd_cmd_len),
    .rd_cmd_job   (rd_cmd_job),
    .rd_cmd_tagged(rd_cmd_tagged),
    .rd_cmd_eop   (rd_cmd_eop),
    .rd_dat_valid (rd_dat_valid),
    .rd_dat_bytes (rd_dat_bytes),
    .rd_dat_eop   (rd_dat_eop),
    .rd_credit    (rd_credit),
    .wr_cmd_valid (wr_cmd_valid),
    .wr_cmd_ready (wr_cmd_ready),
    .wr_cmd_addr  (wr_cmd_addr),
    .wr_cmd_len   (wr_cmd_len),
    .wr_cmd_job   (wr_cmd_job),
    .wr_cmd_tagged(wr_cmd_tagged),
    .wr_dat_valid (wr_dat_valid),
    .wr_dat_ready (wr_dat_ready),
    .wr_dat_data  (wr_dat_data),
    .wr_dat_last  (wr_dat_last),
    .wr_done_valid(wr_done_valid),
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
    .job_busy     (job_busy),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .skid_overrun (skid_overrun_unused)
);
