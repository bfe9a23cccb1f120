module en_dma_rd_issue #(
    parameter integer                        CLIENTS  = 7,
    parameter integer                        CREDIT_W = 8,
    parameter         [       CLIENTS*4-1:0] IDS      = {4'd2, 4'd6, 4'd5, 4'd4, 4'd3, 4'd1, 4'd0},
    parameter         [CLIENTS*CREDIT_W-1:0] CREDITS  = {CLIENTS{8'd32}},
    parameter integer                        SLOT_W   = 6,
    parameter integer                        QUEUE_W  = 29 + SLOT_W,
    parameter integer                        TQ_W     = 10 + SLOT_W + $clog2(CLIENTS)
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [        CLIENTS-1:0] cmd_valid,
    output wire [        CLIENTS-1:0] cmd_ready,
    input  wire [     CLIENTS*64-1:0] cmd_addr,
    input  wire [     CLIENTS*24-1:0] cmd_len,
    input  wire [      CLIENTS*4-1:0] cmd_job,
    input  wire [        CLIENTS-1:0] cmd_tagged,
    input  wire [        CLIENTS-1:0] cmd_eop,
    input  wire [               15:0] job_err,
    input  wire                       slot_ready,
    input  wire [         SLOT_W-1:0] slot_id,
    output wire                       slot_take,
    input  wire [        CLIENTS-1:0] queue_room,
    output wire [        CLIENTS-1:0] queue_push,
    output wire [CLIENTS*QUEUE_W-1:0] queue_data,
    output wire                       tq_push_valid,
    output wire [                3:0] tq_push_id,
    output wire [           TQ_W-1:0] tq_push_data,
    input  wire                       tq_push_ready,
    input  wire [               15:0] tq_id_empty,
    output reg                        inj_valid,
    output wire [                3:0] inj_id,
    output wire                       inj_last,
    input  wire                       inj_take,
    output wire [                3:0] m_axi_arid,
    output wire [               63:0] m_axi_araddr,
    output wire [                7:0] m_axi_arlen,
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready
);

  localparam integer CL_W = (CLIENTS > 1) ? $clog2(CLIENTS) : 1;
  localparam integer META_W = 6;
  localparam integer AR_W = 4 + 58 + 4;
  localparam integer SEL_W = CL_W + 4 + 58 + 4 + 4 + 1 + 1;

  // burst descriptors ready for arbitration
  reg  [      CLIENTS-1:0] desc_valid;
  reg  [   CLIENTS*58-1:0] desc_beat;
  reg  [    CLIENTS*4-1:0] desc_count;
  reg  [    CLIENTS*6-1:0] desc_lo;
  reg  [    CLIENTS*7-1:0] desc_hi;
  reg  [      CLIENTS-1:0] desc_last;
  reg  [      CLIENTS-1:0] desc_eop;
  reg  [    CLIENTS*4-1:0] desc_job;
  reg  [      CLIENTS-1:0] desc_tagged;
  reg  [    CLIENTS*5-1:0] desc_out;
  reg  [    CLIENTS*6-1:0] pack_pos;

  wire [      CLIENTS-1:0] issue_req;
  wire [      CLIENTS-1:0] issue_grant;
  wire [      CLIENTS-1:0] desc_fail;
  wire                     issue = |issue_req;
  wire [      CLIENTS-1:0] issue_hot = issue_grant & issue_req;
  wire                     ar_ready;
  wire [CLIENTS*SEL_W-1:0] sel_in;

  genvar c;
  generate
    for (c = 0; c < CLIENTS; c = c + 1) begin : g_client
      wire [63+24+4+1+1:0] fifo_out;
      wire                 fifo_valid;
      wire                 fifo_ready;
      wire                 split_valid;
      wire                 split_ready;
      wire [         57:0] split_beat;
      wire [          3:0] split_count;
      wire [          5:0] split_lo;
      wire [          6:0] split_hi;
      wire                 split_last;
      wire [   META_W-1:0] split_meta;

      // two commands in registers, so the span add starts from a flop and not a queue read
      en_pipe #(
          .WIDTH(64 + 24 + 4 + 1 + 1)
      ) u_cmd (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(cmd_valid[c]),
          .in_ready(cmd_ready[c]),
          .in_data({
            cmd_eop[c], cmd_tagged[c], cmd_job[c*4+:4], cmd_len[c*24+:24], cmd_addr[c*64+:64]
          }),
          .out_valid(fifo_valid),
          .out_ready(fifo_ready),
          .out_data(fifo_out)
      );

      // bytes from the first beat's start to the last byte, less one
      wire [24:0] fifo_span = {19'd0, fifo_out[5:0]} + {1'b0, fifo_out[87:64]} - 25'd1;

      // a burst can complete one beat more than it reads, so it stays below the credit
      localparam integer CREDIT = {{(32 - CREDIT_W) {1'b0}}, CREDITS[c*CREDIT_W+:CREDIT_W]};
      localparam integer LIMIT = (CREDIT > 16) ? 16 : (CREDIT - 1);

      en_dma_split #(
          .LEN_W    (24),
          .META_W   (META_W),
          .BURST_MAX(LIMIT)
      ) u_split (
          .clk        (clk),
          .rst_n      (rst_n),
          .cmd_valid  (fifo_valid),
          .cmd_ready  (fifo_ready),
          .cmd_addr   (fifo_out[63:0]),
          .cmd_span   (fifo_span),
          .cmd_meta   (fifo_out[93:88]),
          .burst_valid(split_valid),
          .burst_ready(split_ready),
          .burst_beat (split_beat),
          .burst_count(split_count),
          .burst_lo   (split_lo),
          .burst_hi   (split_hi),
          .burst_last (split_last),
          .burst_meta (split_meta)
      );

      // output beats this burst completes, from the packing position
      wire split_eop = split_last && split_meta[5];
      wire [7:0] pos_sum = {2'b00, pack_pos[c*6+:6]} + {1'b0, split_hi} + 8'd64 - {2'b00, split_lo};
      wire pos_extra = split_eop && (pos_sum[5:0] != 6'd0);
      wire [4:0] out_beats = {1'b0, split_count} + {3'b000, pos_sum[7:6]} +
          {4'd0, pos_extra} - 5'd1;

      assign split_ready = !desc_valid[c] || issue_hot[c];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          desc_valid[c]    <= 1'b0;
          pack_pos[c*6+:6] <= 6'd0;
        end else begin
          if (split_valid && split_ready) begin
            desc_valid[c]    <= 1'b1;
            pack_pos[c*6+:6] <= split_eop ? 6'd0 : pos_sum[5:0];
          end else if (issue_hot[c]) begin
            desc_valid[c] <= 1'b0;
          end
        end
      end

      always @(posedge clk) begin
        if (split_valid && split_ready) begin
          desc_beat[c*58+:58] <= split_beat;
          desc_count[c*4+:4]  <= split_count;
          desc_lo[c*6+:6]     <= split_lo;
          desc_hi[c*7+:7]     <= split_hi;
          desc_last[c]        <= split_last;
          desc_eop[c]         <= split_eop;
          desc_job[c*4+:4]    <= split_meta[3:0];
          desc_tagged[c]      <= split_meta[4];
          desc_out[c*5+:5]    <= out_beats[4:0];
        end
      end

      // a failed job's burst is served locally, once its id has nothing outstanding
      assign desc_fail[c] = desc_tagged[c] && job_err[desc_job[c*4+:4]];
      assign issue_req[c] = desc_valid[c] && tq_push_ready && slot_ready && queue_room[c] &&
          !inj_valid && (desc_fail[c] ? tq_id_empty[IDS[c*4+:4]] : ar_ready);

      // burst entry of the client's drain queue
      assign queue_push[c] = issue_hot[c];
      assign queue_data[c*QUEUE_W+:QUEUE_W] = {
        desc_out[c*5+:5],
        desc_tagged[c],
        desc_job[c*4+:4],
        desc_last[c],
        desc_eop[c],
        desc_hi[c*7+:7],
        desc_lo[c*6+:6],
        desc_count[c*4+:4],
        slot_id
      };

      // fields for the tag and the address channel
      localparam [CL_W-1:0] INDEX = c;
      assign sel_in[c*SEL_W+:SEL_W] = {
        INDEX,
        IDS[c*4+:4],
        desc_beat[c*58+:58],
        desc_count[c*4+:4],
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
  wire [     3:0] sel_job;
  wire            sel_tagged;
  wire            sel_fail;

  en_onehot_mux #(
      .N    (CLIENTS),
      .WIDTH(SEL_W)
  ) u_sel (
      .sel (issue_grant),
      .data(sel_in),
      .out ({sel_client, sel_id, sel_beat, sel_count, sel_job, sel_tagged, sel_fail})
  );

  // address channel
  wire [AR_W-1:0] ar_out;
  wire [     1:0] ar_count_unused;
  en_fifo #(
      .WIDTH(AR_W),
      .DEPTH(2)
  ) u_ar (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue && !sel_fail),
      .in_ready (ar_ready),
      .in_data  ({sel_count, sel_beat, sel_id}),
      .out_valid(m_axi_arvalid),
      .out_ready(m_axi_arready),
      .out_data (ar_out),
      .count    (ar_count_unused)
  );

  assign m_axi_arid = ar_out[3:0];
  assign m_axi_araddr = {ar_out[61:4], 6'd0};
  assign m_axi_arlen = {4'd0, ar_out[65:62]};

  // burst tag
  assign tq_push_valid = issue;
  assign tq_push_id = sel_id;
  assign tq_push_data = {sel_client, slot_id, sel_count, sel_job, sel_tagged, sel_fail};
  assign slot_take = issue;

  // zero beats of a local burst
  reg [3:0] inj_left;
  reg [3:0] inj_id_q;
  assign inj_id   = inj_id_q;
  assign inj_last = (inj_left == 4'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inj_valid <= 1'b0;
      inj_left  <= 4'd0;
      inj_id_q  <= 4'd0;
    end else if (issue && sel_fail) begin
      inj_valid <= 1'b1;
      inj_left  <= sel_count;
      inj_id_q  <= sel_id;
    end else if (inj_take) begin
      inj_left <= inj_left - 4'd1;
      if (inj_last) begin
        inj_valid <= 1'b0;
      end
    end
  end

endmodule
