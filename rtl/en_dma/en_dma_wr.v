module en_dma_wr #(
    parameter integer                 CLIENTS = 3,
    parameter         [CLIENTS*4-1:0] IDS     = {4'd2, 4'd1, 4'd0},
    parameter integer                 STAGE   = 32,
    parameter integer                 TAGS    = 64
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [    CLIENTS-1:0] cmd_valid,
    output wire [    CLIENTS-1:0] cmd_ready,
    input  wire [ CLIENTS*64-1:0] cmd_addr,
    input  wire [ CLIENTS*13-1:0] cmd_len,
    input  wire [  CLIENTS*4-1:0] cmd_job,
    input  wire [    CLIENTS-1:0] cmd_tagged,
    input  wire [    CLIENTS-1:0] dat_valid,
    output wire [    CLIENTS-1:0] dat_ready,
    input  wire [CLIENTS*256-1:0] dat_data,
    output reg  [    CLIENTS-1:0] done_valid,
    output reg  [    CLIENTS-1:0] done_err,
    input  wire [           15:0] job_err,
    output reg                    err_valid,
    output reg  [            3:0] err_job,
    output reg                    bdone_valid,
    output reg  [            3:0] bdone_job,
    output reg                    ldone_valid,
    output reg  [            3:0] ldone_job,
    output wire [            3:0] m_axi_awid,
    output wire [           63:0] m_axi_awaddr,
    output wire [            7:0] m_axi_awlen,
    output wire                   m_axi_awvalid,
    input  wire                   m_axi_awready,
    output wire [          511:0] m_axi_wdata,
    output wire [           63:0] m_axi_wstrb,
    output wire                   m_axi_wlast,
    output wire                   m_axi_wvalid,
    input  wire                   m_axi_wready,
    input  wire [            3:0] m_axi_bid,
    input  wire [            1:0] m_axi_bresp,
    input  wire                   m_axi_bvalid,
    output reg                    m_axi_bready
);

  localparam integer CL_W = (CLIENTS > 1) ? $clog2(CLIENTS) : 1;
  localparam integer ST_W = $clog2(STAGE);
  localparam integer CNT_W = ST_W + 1;
  localparam integer TQ_W = CL_W + 6;
  localparam integer AW_W = 1 + CL_W + 4 + 58 + 4 + 6 + 7;
  localparam integer WQ_W = 1 + CL_W + 4 + 6 + 7;
  localparam integer WQ_DEPTH = 8;
  localparam integer WOUT_DEPTH = 4;
  localparam integer WOUT_W = 512 + 64 + 1;
  localparam integer SEL_W = CL_W + 4 + 58 + 4 + 6 + 7 + 1 + 4 + 1 + 1;

  wire [      CLIENTS-1:0] issue_req;
  wire [      CLIENTS-1:0] issue_grant;
  wire [      CLIENTS-1:0] issue_hot = issue_grant & issue_req;
  wire                     issue = |issue_req;
  wire [      CLIENTS-1:0] desc_fail;
  wire                     aw_ready;
  wire                     tq_push_ready;
  wire [             15:0] tq_id_empty;
  wire [CLIENTS*SEL_W-1:0] sel_in;

  wire [   CLIENTS*58-1:0] desc_beat;
  wire [    CLIENTS*4-1:0] desc_count;
  wire [    CLIENTS*6-1:0] desc_lo;
  wire [    CLIENTS*7-1:0] desc_hi;
  wire [      CLIENTS-1:0] desc_last;
  wire [    CLIENTS*4-1:0] desc_job;
  wire [      CLIENTS-1:0] desc_tagged;

  // w engine controls per client
  wire [      CLIENTS-1:0] ram_rd_en;
  wire [      CLIENTS-1:0] skip_en;
  wire [              4:0] skip_beats;
  wire [  CLIENTS*512-1:0] ram_rd_data;

  genvar c;
  generate
    for (c = 0; c < CLIENTS; c = c + 1) begin : g_client
      wire        split_in_ready;
      wire        data_in_ready;
      wire [81:0] split_out;
      wire        split_fifo_valid;
      wire        split_fifo_ready;
      wire [18:0] data_out;
      wire [ 1:0] cmd_count_unused;
      wire [ 2:0] data_count_unused;
      wire        data_fifo_valid;
      wire        desc_valid;
      wire        word_take;
      wire        word_final;
      wire        word_opens;
      reg  [ 6:0] word_index;

      assign cmd_ready[c] = split_in_ready && data_in_ready;

      en_fifo #(
          .WIDTH(82),
          .DEPTH(2)
      ) u_cmd (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (cmd_valid[c] && data_in_ready),
          .in_ready (split_in_ready),
          .in_data  ({cmd_tagged[c], cmd_job[c*4+:4], cmd_len[c*13+:13], cmd_addr[c*64+:64]}),
          .out_valid(split_fifo_valid),
          .out_ready(split_fifo_ready),
          .out_data (split_out),
          .count    (cmd_count_unused)
      );

      // bytes from the first beat's start to the last byte, less one
      wire [13:0] split_span = {8'd0, split_out[5:0]} + {1'b0, split_out[76:64]} - 14'd1;

      en_dma_split #(
          .LEN_W (13),
          .META_W(5)
      ) u_split (
          .clk        (clk),
          .rst_n      (rst_n),
          .cmd_valid  (split_fifo_valid),
          .cmd_ready  (split_fifo_ready),
          .cmd_addr   (split_out[63:0]),
          .cmd_span   (split_span),
          .cmd_meta   (split_out[81:77]),
          .burst_valid(desc_valid),
          .burst_ready(issue_hot[c]),
          .burst_beat (desc_beat[c*58+:58]),
          .burst_count(desc_count[c*4+:4]),
          .burst_lo   (desc_lo[c*6+:6]),
          .burst_hi   (desc_hi[c*7+:7]),
          .burst_last (desc_last[c]),
          .burst_meta ({desc_tagged[c], desc_job[c*4+:4]})
      );

      en_fifo #(
          .WIDTH(19),
          .DEPTH(4)
      ) u_data_cmd (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (cmd_valid[c] && split_in_ready),
          .in_ready (data_in_ready),
          .in_data  ({cmd_len[c*13+:13], cmd_addr[c*64+:6]}),
          .out_valid(data_fifo_valid),
          .out_ready(word_take && word_final),
          .out_data (data_out),
          .count    (data_count_unused)
      );

      // word intake
      wire [5:0] data_off = data_out[5:0];
      wire [6:0] data_last_word;
      wire [4:0] data_len_low_unused;
      wire       data_len_top_unused;
      assign {data_len_top_unused, data_last_word, data_len_low_unused} = data_out[18:6] - 13'd1;
      wire             data_small = (data_out[18:6] <= 13'd32);
      reg  [CNT_W-1:0] free_count;
      reg  [CNT_W-1:0] staged_count;

      assign word_final = (word_index == data_last_word);
      assign word_opens = data_small || !word_index[0];

      assign dat_ready[c] = data_fifo_valid && (!word_opens || (free_count != {CNT_W{1'b0}}));
      assign word_take    = dat_valid[c] && dat_ready[c];

      reg            s1_valid;
      reg [   255:0] s1_word;
      reg            s1_small;
      reg [     5:0] s1_off;
      reg            s1_upper;
      reg            s1_final;
      reg [   255:0] low_word;
      reg [ST_W-1:0] write_ptr;
      reg [ST_W-1:0] read_ptr;

      always @(posedge clk) begin
        s1_word  <= dat_data[c*256+:256];
        s1_small <= data_small;
        s1_off   <= data_off;
        s1_upper <= word_index[0];
        s1_final <= word_final;
      end

      // beat assembly into the staging memory
      reg [511:0] beat_data;
      always @* begin
        beat_data = {256'd0, s1_word};
        if (s1_small) begin
          if (s1_off[0]) beat_data = {beat_data[503:0], 8'd0};
          if (s1_off[1]) beat_data = {beat_data[495:0], 16'd0};
          if (s1_off[2]) beat_data = {beat_data[479:0], 32'd0};
          if (s1_off[3]) beat_data = {beat_data[447:0], 64'd0};
          if (s1_off[4]) beat_data = {beat_data[383:0], 128'd0};
          if (s1_off[5]) beat_data = {beat_data[255:0], 256'd0};
        end else if (s1_upper) begin
          beat_data = {s1_word, low_word};
        end
      end
      wire beat_write = s1_valid && (s1_small || s1_upper || s1_final);

      always @(posedge clk) begin
        if (s1_valid && !s1_small && !s1_upper) begin
          low_word <= s1_word;
        end
      end

      en_ram_1r1w #(
          .WIDTH(512),
          .DEPTH(STAGE),
          .HOLD (0)
      ) u_stage (
          .clk    (clk),
          .rd_en  (ram_rd_en[c]),
          .rd_addr(read_ptr),
          .rd_data(ram_rd_data[c*512+:512]),
          .wr_en  (beat_write),
          .wr_addr(write_ptr),
          .wr_data(beat_data)
      );

      wire [CNT_W-1:0] issue_beats = {{(CNT_W - 4) {1'b0}}, desc_count[c*4+:4]} + 1'b1;
      wire [CNT_W-1:0] skip_count = {{(CNT_W - 5) {1'b0}}, skip_beats};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          s1_valid     <= 1'b0;
          word_index   <= 7'd0;
          write_ptr    <= {ST_W{1'b0}};
          read_ptr     <= {ST_W{1'b0}};
          free_count   <= STAGE[CNT_W-1:0];
          staged_count <= {CNT_W{1'b0}};
        end else begin
          s1_valid <= word_take;
          if (word_take) begin
            word_index <= word_final ? 7'd0 : (word_index + 7'd1);
          end
          if (beat_write) begin
            write_ptr <= write_ptr + 1'b1;
          end
          if (ram_rd_en[c]) begin
            read_ptr <= read_ptr + 1'b1;
          end else if (skip_en[c]) begin
            read_ptr <= read_ptr + skip_count[ST_W-1:0];
          end
          free_count <= free_count - {{(CNT_W - 1) {1'b0}}, (word_take && word_opens)} +
              {{(CNT_W - 1) {1'b0}}, ram_rd_en[c]} + (skip_en[c] ? skip_count : {CNT_W{1'b0}});
          staged_count <= staged_count + {{(CNT_W - 1) {1'b0}}, beat_write} -
              (issue_hot[c] ? issue_beats : {CNT_W{1'b0}});
        end
      end

      // a burst goes out once all of its beats are staged
      assign desc_fail[c] = desc_tagged[c] && job_err[desc_job[c*4+:4]];
      assign issue_req[c] = desc_valid && (staged_count >= issue_beats) && aw_ready &&
          (desc_fail[c] ? tq_id_empty[IDS[c*4+:4]] : tq_push_ready);

      localparam [CL_W-1:0] INDEX = c;
      assign sel_in[c*SEL_W+:SEL_W] = {
        INDEX,
        IDS[c*4+:4],
        desc_beat[c*58+:58],
        desc_count[c*4+:4],
        desc_lo[c*6+:6],
        desc_hi[c*7+:7],
        desc_last[c],
        desc_job[c*4+:4],
        desc_tagged[c],
        desc_fail[c]
      };
    end
  endgenerate

  en_arb_rr #(
      .N(CLIENTS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (issue_req),
      .grant  (issue_grant),
      .advance(issue)
  );

  // granted descriptor
  wire [CL_W-1:0] sel_client;
  wire [     3:0] sel_id;
  wire [    57:0] sel_beat;
  wire [     3:0] sel_count;
  wire [     5:0] sel_lo;
  wire [     6:0] sel_hi;
  wire            sel_last;
  wire [     3:0] sel_job;
  wire            sel_tagged;
  wire            sel_fail;

  en_onehot_mux #(
      .N    (CLIENTS),
      .WIDTH(SEL_W)
  ) u_sel (
      .sel(issue_grant),
      .data(sel_in),
      .out({
        sel_client,
        sel_id,
        sel_beat,
        sel_count,
        sel_lo,
        sel_hi,
        sel_last,
        sel_job,
        sel_tagged,
        sel_fail
      })
  );

  // outstanding bursts per id
  wire [TQ_W-1:0] tq_look_data;
  wire            tq_look_valid_unused;
  wire [     6:0] tq_count_unused;
  reg             b_valid_s1;
  reg  [     3:0] b_id_s1;
  reg             b_err_s1;

  en_dma_tagq #(
      .TAGS  (TAGS),
      .IDS   (16),
      .DATA_W(TQ_W)
  ) u_tagq (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(issue && !sel_fail),
      .push_id   (sel_id),
      .push_data ({sel_client, sel_last, sel_job, sel_tagged}),
      .push_ready(tq_push_ready),
      .look_id   (b_id_s1),
      .look_valid(tq_look_valid_unused),
      .look_data (tq_look_data),
      .pop_valid (b_valid_s1),
      .id_empty  (tq_id_empty),
      .tag_count (tq_count_unused)
  );

  // address channel, with local bursts passing through to skip their data
  wire [              AW_W-1:0] aw_out;
  wire                          aw_out_valid;
  wire                          aw_local = aw_out[AW_W-1];
  wire                          wq_ready;
  wire [                   1:0] aw_count_unused;
  wire [$clog2(WQ_DEPTH+1)-1:0] wq_count_unused;
  wire                          wout_ready_unused;
  wire                          bresp_low_unused = m_axi_bresp[0];
  wire                          aw_pop = aw_out_valid && wq_ready && (aw_local || m_axi_awready);

  en_fifo #(
      .WIDTH(AW_W),
      .DEPTH(2)
  ) u_aw (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (aw_ready),
      .in_data  ({sel_fail, sel_client, sel_id, sel_beat, sel_count, sel_lo, sel_hi}),
      .out_valid(aw_out_valid),
      .out_ready(aw_pop),
      .out_data (aw_out),
      .count    (aw_count_unused)
  );

  assign m_axi_awvalid = aw_out_valid && !aw_local && wq_ready;
  assign m_axi_awid    = aw_out[AW_W-2-CL_W-:4];
  assign m_axi_awaddr  = {aw_out[74:17], 6'd0};
  assign m_axi_awlen   = {4'd0, aw_out[16:13]};

  // w engine
  wire [WQ_W-1:0] wq_out;
  wire wq_valid;
  wire wq_local = wq_out[WQ_W-1];
  wire [CL_W-1:0] wq_client = wq_out[WQ_W-2-:CL_W];
  wire [3:0] wq_count = wq_out[16:13];
  wire [5:0] wq_lo = wq_out[12:7];
  wire [6:0] wq_hi = wq_out[6:0];
  reg [3:0] w_beat;
  wire w_final = (w_beat == wq_count);
  wire [$clog2(WOUT_DEPTH+1)-1:0] wout_count;
  reg rd_valid_q;
  reg [CL_W-1:0] rd_client_q;
  reg [63:0] rd_strb_q;
  reg rd_last_q;
  wire [$clog2(
WOUT_DEPTH+1
):0] w_pending = {1'b0, wout_count} + {{($clog2(
      WOUT_DEPTH + 1
  )) {1'b0}}, rd_valid_q};
  wire w_room = (w_pending < WOUT_DEPTH[$clog2(WOUT_DEPTH+1):0]);
  wire w_read = wq_valid && !wq_local && w_room;
  wire w_skip = wq_valid && wq_local;
  wire wq_pop = w_skip || (w_read && w_final);

  en_fifo #(
      .WIDTH(WQ_W),
      .DEPTH(WQ_DEPTH)
  ) u_wq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_pop),
      .in_ready (wq_ready),
      .in_data  ({aw_local, aw_out[AW_W-2-:CL_W], aw_out[16:0]}),
      .out_valid(wq_valid),
      .out_ready(wq_pop),
      .out_data (wq_out),
      .count    (wq_count_unused)
  );

  genvar r;
  generate
    for (r = 0; r < CLIENTS; r = r + 1) begin : g_read
      assign ram_rd_en[r] = w_read && (wq_client == r);
      assign skip_en[r]   = w_skip && (wq_client == r);
    end
  endgenerate
  assign skip_beats = {1'b0, wq_count} + 5'd1;

  wire [ 5:0] strb_lo = (w_beat == 4'd0) ? wq_lo : 6'd0;
  wire [ 6:0] strb_hi = w_final ? wq_hi : 7'd64;
  wire [ 6:0] strb_gap = 7'd64 - strb_hi;
  wire [63:0] strb = ({64{1'b1}} << strb_lo) & ({64{1'b1}} >> strb_gap);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat     <= 4'd0;
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= w_read;
      if (w_read) begin
        w_beat <= w_final ? 4'd0 : (w_beat + 4'd1);
      end
    end
  end

  always @(posedge clk) begin
    rd_client_q <= wq_client;
    rd_strb_q   <= strb;
    rd_last_q   <= w_final;
  end

  reg     [511:0] rd_beat;
  integer         source;
  always @* begin
    rd_beat = 512'd0;
    for (source = 0; source < CLIENTS; source = source + 1) begin
      if (rd_client_q == source[CL_W-1:0]) rd_beat = ram_rd_data[source*512+:512];
    end
  end

  wire [WOUT_W-1:0] wout_data;
  en_fifo #(
      .WIDTH(WOUT_W),
      .DEPTH(WOUT_DEPTH)
  ) u_wout (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_valid_q),
      .in_ready (wout_ready_unused),
      .in_data  ({rd_last_q, rd_strb_q, rd_beat}),
      .out_valid(m_axi_wvalid),
      .out_ready(m_axi_wready),
      .out_data (wout_data),
      .count    (wout_count)
  );

  assign m_axi_wdata = wout_data[511:0];
  assign m_axi_wstrb = wout_data[575:512];
  assign m_axi_wlast = wout_data[576];

  // write responses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_bready <= 1'b0;
      b_valid_s1   <= 1'b0;
    end else begin
      m_axi_bready <= 1'b1;
      b_valid_s1   <= m_axi_bvalid && m_axi_bready;
    end
  end

  always @(posedge clk) begin
    b_id_s1  <= m_axi_bid;
    b_err_s1 <= m_axi_bresp[1];
  end

  wire    [   CL_W-1:0] b_client = tq_look_data[TQ_W-1-:CL_W];
  wire                  b_last = tq_look_data[5];
  wire    [        3:0] b_job = tq_look_data[4:1];
  wire                  b_tagged = tq_look_data[0];

  reg     [CLIENTS-1:0] cmd_err;
  integer               j;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_err     <= {CLIENTS{1'b0}};
      done_valid  <= {CLIENTS{1'b0}};
      done_err    <= {CLIENTS{1'b0}};
      err_valid   <= 1'b0;
      err_job     <= 4'd0;
      bdone_valid <= 1'b0;
      bdone_job   <= 4'd0;
      ldone_valid <= 1'b0;
      ldone_job   <= 4'd0;
    end else begin
      err_valid   <= b_valid_s1 && b_err_s1 && b_tagged;
      err_job     <= b_job;
      bdone_valid <= b_valid_s1 && b_last && b_tagged;
      bdone_job   <= b_job;
      ldone_valid <= issue && sel_fail && sel_last;
      ldone_job   <= sel_job;
      for (j = 0; j < CLIENTS; j = j + 1) begin
        done_valid[j] <= 1'b0;
        if (b_valid_s1 && (b_client == j[CL_W-1:0])) begin
          done_valid[j] <= b_last;
          done_err[j]   <= cmd_err[j] || b_err_s1;
          cmd_err[j]    <= b_last ? 1'b0 : (cmd_err[j] || b_err_s1);
        end else if (issue && sel_fail && (sel_client == j[CL_W-1:0])) begin
          done_valid[j] <= sel_last;
          done_err[j]   <= 1'b1;
          cmd_err[j]    <= !sel_last;
        end
      end
    end
  end

endmodule
