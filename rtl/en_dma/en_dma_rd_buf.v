module en_dma_rd_buf #(
    parameter integer                        CLIENTS  = 7,
    parameter integer                        CREDIT_W = 8,
    parameter         [CLIENTS*CREDIT_W-1:0] CREDITS  = {CLIENTS{8'd32}},
    parameter         [       CLIENTS*8-1:0] CAPS     = {CLIENTS{8'd16}},
    parameter integer                        SLOTS    = 64,
    parameter integer                        SLOT_W   = 6,
    parameter integer                        QUEUE_W  = 29 + SLOT_W,
    parameter integer                        TQ_W     = 10 + SLOT_W + $clog2(CLIENTS),
    parameter integer                        CL_W     = (CLIENTS > 1) ? $clog2(CLIENTS) : 1
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [                3:0] m_axi_rid,
    input  wire [              511:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                       m_axi_rvalid,
    output reg                        m_axi_rready,
    input  wire                       inj_valid,
    input  wire [                3:0] inj_id,
    output wire                       inj_take,
    output wire [                3:0] tq_look_id,
    input  wire [           TQ_W-1:0] tq_look_data,
    output wire                       tq_pop,
    output wire                       slot_ready,
    output wire [         SLOT_W-1:0] slot_id,
    input  wire                       slot_take,
    input  wire [        CLIENTS-1:0] queue_push,
    input  wire [CLIENTS*QUEUE_W-1:0] queue_data,
    output wire [        CLIENTS-1:0] queue_room,
    input  wire [        CLIENTS-1:0] credit_ret,
    output reg                        err_valid,
    output reg  [                3:0] err_job,
    output reg                        out_valid,
    output reg  [           CL_W-1:0] out_client,
    output reg  [                5:0] out_lo,
    output reg  [                6:0] out_bytes,
    output reg                        out_eop,
    output wire                       out_err,
    output reg  [              511:0] out_data,
    output reg                        out_done,
    output reg  [                3:0] out_job
);

  localparam integer BANKS = 4;
  localparam integer BANK_DEPTH = SLOTS * 16 / BANKS;
  localparam integer BANK_W = $clog2(BANK_DEPTH);
  localparam integer BEAT_W = SLOT_W + 4;
  localparam integer COUNT_W = 12;
  localparam integer PICK_W = CL_W + SLOT_W + 4 + 2 + 6 + 7 + 1 + 1 + 4;

  // tag fields
  localparam integer TQ_LOCAL = 0;
  localparam integer TQ_TAGGED = 1;
  localparam integer TQ_JOB = 2;
  localparam integer TQ_COUNT = 6;
  localparam integer TQ_SLOT = 10;
  localparam integer TQ_CLIENT = 10 + SLOT_W;

  // drain queue fields
  localparam integer Q_SLOT = 0;
  localparam integer Q_COUNT = SLOT_W;
  localparam integer Q_LO = SLOT_W + 4;
  localparam integer Q_HI = SLOT_W + 10;
  localparam integer Q_EOP = SLOT_W + 17;
  localparam integer Q_LAST = SLOT_W + 18;
  localparam integer Q_JOB = SLOT_W + 19;
  localparam integer Q_TAGGED = SLOT_W + 23;
  localparam integer Q_OUT = SLOT_W + 24;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_rready <= 1'b0;
    end else begin
      m_axi_rready <= 1'b1;
    end
  end

  // capture r or a local beat
  wire         r_take = m_axi_rvalid && m_axi_rready;
  wire         rresp_low_unused = m_axi_rresp[0];
  reg          s1_valid;
  reg  [  3:0] s1_id;
  reg          s1_err;
  reg  [511:0] s1_data;

  assign inj_take = inj_valid && !r_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= r_take || inj_valid;
    end
  end

  always @(posedge clk) begin
    s1_id   <= r_take ? m_axi_rid : inj_id;
    s1_err  <= r_take ? m_axi_rresp[1] : 1'b1;
    s1_data <= m_axi_rdata;
  end

  // burst tag of the beat and its place in the slot
  reg  [       3:0] beat_index                                 [0:15];
  wire [       3:0] s1_index = beat_index[s1_id];
  wire              tag_local = tq_look_data[TQ_LOCAL];
  wire              tag_tagged = tq_look_data[TQ_TAGGED];
  wire [       3:0] tag_job = tq_look_data[TQ_JOB+:4];
  wire [       3:0] tag_count = tq_look_data[TQ_COUNT+:4];
  wire [SLOT_W-1:0] tag_slot = tq_look_data[TQ_SLOT+:SLOT_W];
  wire [  CL_W-1:0] tag_client = tq_look_data[TQ_CLIENT+:CL_W];
  wire              s1_final = (s1_index == tag_count);
  wire              s1_bad = s1_err || tag_local;

  assign tq_look_id = s1_id;
  assign tq_pop     = s1_valid && s1_final;

  reg                  w_valid;
  reg     [       1:0] w_bank;
  reg     [BANK_W-1:0] w_addr;
  reg     [BEAT_W-1:0] w_beat;
  reg                  w_err;
  reg     [     511:0] w_data;
  reg     [  CL_W-1:0] w_client;

  integer              i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid   <= 1'b0;
      err_valid <= 1'b0;
      for (i = 0; i < 16; i = i + 1) begin
        beat_index[i] <= 4'd0;
      end
    end else begin
      w_valid   <= s1_valid;
      err_valid <= s1_valid && s1_err && tag_tagged && !tag_local;
      if (s1_valid) begin
        beat_index[s1_id] <= s1_final ? 4'd0 : (s1_index + 4'd1);
      end
    end
  end

  always @(posedge clk) begin
    w_bank   <= s1_index[1:0] + tag_slot[1:0];
    w_addr   <= {tag_slot, s1_index[3:2]};
    w_beat   <= {tag_slot, s1_index};
    w_err    <= s1_bad;
    w_data   <= s1_bad ? 512'd0 : s1_data;
    w_client <= tag_client;
    err_job  <= tag_job;
  end

  // drain queues, one per client, in issue order
  wire [       CLIENTS-1:0] drain_req;
  wire [       CLIENTS-1:0] drain_grant;
  wire [       CLIENTS-1:0] drain_final;
  wire [CLIENTS*PICK_W-1:0] pick_in;
  wire                      drain = |drain_req;

  genvar c;
  generate
    for (c = 0; c < CLIENTS; c = c + 1) begin : g_client
      localparam integer CAP = {24'd0, CAPS[c*8+:8]};
      localparam [CL_W-1:0] INDEX = c;

      wire                     head_valid;
      wire [      QUEUE_W-1:0] head;
      wire [$clog2(CAP+1)-1:0] queue_count_unused;
      reg  [              3:0] beat;
      reg  [      COUNT_W-1:0] arrived;
      reg  [      COUNT_W-1:0] drained;
      reg  [     CREDIT_W-1:0] credit;

      wire                     head_pop = drain_grant[c] && drain_final[c];

      en_fifo #(
          .WIDTH(QUEUE_W),
          .DEPTH(CAP)
      ) u_queue (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (queue_push[c]),
          .in_ready (queue_room[c]),
          .in_data  (queue_data[c*QUEUE_W+:QUEUE_W]),
          .out_valid(head_valid),
          .out_ready(head_pop),
          .out_data (head),
          .count    (queue_count_unused)
      );

      wire [SLOT_W-1:0] head_slot = head[Q_SLOT+:SLOT_W];
      wire [       3:0] head_count = head[Q_COUNT+:4];
      wire [       5:0] head_lo = head[Q_LO+:6];
      wire [       6:0] head_hi = head[Q_HI+:7];
      wire              head_eop = head[Q_EOP];
      wire              head_last = head[Q_LAST];
      wire [       3:0] head_job = head[Q_JOB+:4];
      wire              head_tagged = head[Q_TAGGED];
      wire [       4:0] head_out = head[Q_OUT+:5];

      // credit for every packed beat of the burst is taken with its first beat
      wire              first = (beat == 4'd0);
      wire              credit_ok = !first || (credit >= {{(CREDIT_W - 5) {1'b0}}, head_out});
      wire              landed = (arrived != drained);
      wire [       1:0] bank = beat[1:0] + head_slot[1:0];
      wire              bank_busy = w_valid && (w_bank == bank);

      assign drain_final[c] = (beat == head_count);
      assign drain_req[c] = head_valid && landed && credit_ok && !bank_busy;
      assign pick_in[c*PICK_W+:PICK_W] = {
        INDEX,
        head_slot,
        beat,
        bank,
        first ? head_lo : 6'd0,
        drain_final[c] ? head_hi : 7'd64,
        drain_final[c] && head_eop,
        drain_final[c] && head_last && head_tagged,
        head_job
      };

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          beat    <= 4'd0;
          arrived <= {COUNT_W{1'b0}};
          drained <= {COUNT_W{1'b0}};
          credit  <= CREDITS[c*CREDIT_W+:CREDIT_W];
        end else begin
          if (w_valid && (w_client == INDEX)) begin
            arrived <= arrived + 1'b1;
          end
          if (drain_grant[c]) begin
            beat    <= drain_final[c] ? 4'd0 : (beat + 4'd1);
            drained <= drained + 1'b1;
          end
          credit <= credit + {{(CREDIT_W - 1) {1'b0}}, credit_ret[c]} -
              ((drain_grant[c] && first) ? {{(CREDIT_W - 5) {1'b0}}, head_out} :
                                           {CREDIT_W{1'b0}});
        end
      end
    end
  endgenerate

  en_arb_rr #(
      .N(CLIENTS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (drain_req),
      .grant  (drain_grant),
      .advance(drain)
  );

  wire [  CL_W-1:0] pick_client;
  wire [SLOT_W-1:0] pick_slot;
  wire [       3:0] pick_beat;
  wire [       1:0] pick_bank;
  wire [       5:0] pick_lo;
  wire [       6:0] pick_hi;
  wire              pick_eop;
  wire              pick_done;
  wire [       3:0] pick_job;

  en_onehot_mux #(
      .N    (CLIENTS),
      .WIDTH(PICK_W)
  ) u_pick (
      .sel(drain_grant),
      .data(pick_in),
      .out({
        pick_client,
        pick_slot,
        pick_beat,
        pick_bank,
        pick_lo,
        pick_hi,
        pick_eop,
        pick_done,
        pick_job
      })
  );

  wire                 release_slot = |(drain_grant & drain_final);

  // slot allocation, searched without this cycle's release like the burst tags
  reg     [ SLOTS-1:0] slot_busy;
  reg     [ SLOTS-1:0] busy_search;
  reg     [ SLOTS-1:0] busy_next;
  reg     [SLOT_W-1:0] free_next;
  reg                  free_any;
  reg     [SLOT_W-1:0] slot_free;
  reg                  slot_free_valid;
  integer              t;

  assign slot_ready = slot_free_valid;
  assign slot_id    = slot_free;

  always @* begin
    busy_search = slot_busy;
    if (slot_take) busy_search[slot_free] = 1'b1;
    busy_next = busy_search;
    if (release_slot) busy_next[pick_slot] = 1'b0;
    free_next = {SLOT_W{1'b0}};
    free_any  = 1'b0;
    for (t = SLOTS - 1; t >= 0; t = t - 1) begin
      if (!busy_search[t]) begin
        free_next = t[SLOT_W-1:0];
        free_any  = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy       <= {SLOTS{1'b0}};
      slot_free       <= {SLOT_W{1'b0}};
      slot_free_valid <= 1'b0;
    end else begin
      slot_busy       <= busy_next;
      slot_free       <= free_next;
      slot_free_valid <= free_any;
    end
  end

  // beat buffer, banked by beat and slot so a landing beat and a drained beat rarely meet
  wire [BANKS*512-1:0] bank_rdata;

  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      wire write_here = w_valid && (w_bank == b);
      wire read_here = drain && (pick_bank == b);

      en_ram_sp #(
          .WIDTH(512),
          .DEPTH(BANK_DEPTH),
          .HOLD (0)
      ) u_ram (
          .clk  (clk),
          .en   (write_here || read_here),
          .we   (write_here),
          .addr (write_here ? w_addr : {pick_slot, pick_beat[3:2]}),
          .wdata(w_data),
          .rdata(bank_rdata[b*512+:512])
      );
    end
  endgenerate

  // read cycle
  reg              d1_valid;
  reg [       1:0] d1_bank;
  reg [BEAT_W-1:0] d1_beat;
  reg [  CL_W-1:0] d1_client;
  reg [       5:0] d1_lo;
  reg [       6:0] d1_hi;
  reg              d1_eop;
  reg              d1_done;
  reg [       3:0] d1_job;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid  <= 1'b0;
      d1_done   <= 1'b0;
      out_valid <= 1'b0;
      out_done  <= 1'b0;
    end else begin
      d1_valid  <= drain;
      d1_done   <= drain && pick_done;
      out_valid <= d1_valid;
      out_done  <= d1_done;
    end
  end

  always @(posedge clk) begin
    d1_bank   <= pick_bank;
    d1_beat   <= {pick_slot, pick_beat};
    d1_client <= pick_client;
    d1_lo     <= pick_lo;
    d1_hi     <= pick_hi;
    d1_eop    <= pick_eop;
    d1_job    <= pick_job;
  end

  // error flag of every buffered beat, read in the cycle after the drain like the beat itself
  en_ram_1r1w #(
      .WIDTH(1),
      .DEPTH(SLOTS * 16),
      .HOLD (0)
  ) u_err (
      .clk    (clk),
      .rd_en  (d1_valid),
      .rd_addr(d1_beat),
      .rd_data(out_err),
      .wr_en  (w_valid),
      .wr_addr(w_beat),
      .wr_data(w_err)
  );

  // beat out to the packer
  always @(posedge clk) begin
    out_client <= d1_client;
    out_lo     <= d1_lo;
    out_bytes  <= d1_hi - {1'b0, d1_lo};
    out_eop    <= d1_eop;
    out_data   <= bank_rdata[d1_bank*512+:512];
    out_job    <= d1_job;
  end

endmodule
