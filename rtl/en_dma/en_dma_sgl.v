module en_dma_sgl #(
    parameter integer PORTS = 2,
    parameter integer BEATS = 64
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire [    PORTS-1:0] sgl_cmd_valid,
    output wire [    PORTS-1:0] sgl_cmd_ready,
    input  wire [ PORTS*64-1:0] sgl_cmd_addr,
    input  wire [ PORTS*16-1:0] sgl_cmd_cnt,
    input  wire [  PORTS*4-1:0] sgl_cmd_job,
    output wire [    PORTS-1:0] sgl_seg_valid,
    input  wire [    PORTS-1:0] sgl_seg_ready,
    output wire [ PORTS*64-1:0] sgl_seg_addr,
    output wire [ PORTS*32-1:0] sgl_seg_len,
    output wire [    PORTS-1:0] sgl_seg_last,
    output wire [    PORTS-1:0] sgl_seg_err,
    output wire [    PORTS-1:0] rd_valid,
    input  wire [    PORTS-1:0] rd_ready,
    output wire [ PORTS*64-1:0] rd_addr,
    output wire [ PORTS*24-1:0] rd_len,
    output wire [  PORTS*4-1:0] rd_job,
    output wire [    PORTS-1:0] rd_eop,
    input  wire [    PORTS-1:0] dat_valid,
    input  wire [PORTS*512-1:0] dat_data,
    input  wire [    PORTS-1:0] dat_eop,
    input  wire [    PORTS-1:0] dat_err,
    output wire [    PORTS-1:0] credit
);

  localparam integer ENTRIES = 4;
  localparam integer ENTRY_W = 96;
  localparam integer BEAT_W = ENTRIES * ENTRY_W + 2;
  localparam integer LISTS = 4;
  localparam integer PTR_W = $clog2(BEATS);
  localparam integer CNT_W = $clog2(BEATS + 1);

  genvar p;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_port

      // one read per list, split into bursts by the read path
      wire        cnt_ready;
      wire [15:0] cmd_cnt = sgl_cmd_cnt[p*16+:16];

      assign sgl_cmd_ready[p]  = rd_ready[p] && cnt_ready;
      assign rd_valid[p]       = sgl_cmd_valid[p] && cnt_ready;
      assign rd_addr[p*64+:64] = sgl_cmd_addr[p*64+:64];
      assign rd_len[p*24+:24]  = {4'd0, cmd_cnt, 4'd0};
      assign rd_job[p*4+:4]    = sgl_cmd_job[p*4+:4];
      assign rd_eop[p]         = 1'b1;

      // entry counts of the lists in flight
      wire [               15:0] cnt_out;
      wire                       cnt_valid;
      wire                       cnt_pop;
      wire [$clog2(LISTS+1)-1:0] cnt_count_unused;

      en_fifo #(
          .WIDTH(16),
          .DEPTH(LISTS)
      ) u_cnt (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (sgl_cmd_valid[p] && rd_ready[p]),
          .in_ready (cnt_ready),
          .in_data  (cmd_cnt),
          .out_valid(cnt_valid),
          .out_ready(cnt_pop),
          .out_data (cnt_out),
          .count    (cnt_count_unused)
      );

      // beats of entries, address and length only
      wire [BEAT_W-1:0] beat_in;
      wire [BEAT_W-1:0] beat_out;
      wire              beat_valid;
      wire              beat_pop;
      wire [     127:0] dat_pad_unused;

      genvar e;
      for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
        assign beat_in[e*ENTRY_W+:ENTRY_W] = dat_data[p*512+e*128+:ENTRY_W];
        assign dat_pad_unused[e*32+:32] = dat_data[p*512+e*128+ENTRY_W+:32];
      end
      assign beat_in[BEAT_W-1-:2] = {dat_eop[p], dat_err[p]};

      // beat store, bounded by the credit of the read client
      reg  [ PTR_W-1:0] store_wr;
      reg  [ PTR_W-1:0] store_rd;
      reg  [ CNT_W-1:0] store_count;
      reg               read_s1;
      reg               beat_held;
      reg  [BEAT_W-1:0] beat_reg;
      wire [BEAT_W-1:0] store_data;

      // the next beat is read as the current one leaves, so one-entry beats keep the rate
      wire              store_read = (store_count != {CNT_W{1'b0}}) && (!beat_valid || beat_pop);

      en_ram_1r1w #(
          .WIDTH(BEAT_W),
          .DEPTH(BEATS),
          .HOLD (0)
      ) u_store (
          .clk    (clk),
          .rd_en  (store_read),
          .rd_addr(store_rd),
          .rd_data(store_data),
          .wr_en  (dat_valid[p]),
          .wr_addr(store_wr),
          .wr_data(beat_in)
      );

      assign beat_valid = read_s1 || beat_held;
      assign beat_out   = read_s1 ? store_data : beat_reg;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          store_wr    <= {PTR_W{1'b0}};
          store_rd    <= {PTR_W{1'b0}};
          store_count <= {CNT_W{1'b0}};
          read_s1     <= 1'b0;
          beat_held   <= 1'b0;
        end else begin
          if (dat_valid[p]) store_wr <= store_wr + 1'b1;
          if (store_read) store_rd <= store_rd + 1'b1;
          if (dat_valid[p] != store_read) begin
            store_count <= dat_valid[p] ? store_count + 1'b1 : store_count - 1'b1;
          end
          read_s1   <= store_read;
          beat_held <= beat_valid && !beat_pop;
        end
      end

      always @(posedge clk) begin
        if (read_s1 && !beat_pop) beat_reg <= store_data;
      end

      assign credit[p] = beat_pop;

      // segments in list order
      reg  [        1:0] seg_entry;
      reg  [       15:0] seg_index;
      reg                seg_drop;
      wire               beat_eop = beat_out[BEAT_W-1];
      wire               beat_err = beat_out[BEAT_W-2];
      wire [ENTRY_W-1:0] seg_word = beat_out[seg_entry*ENTRY_W+:ENTRY_W];
      wire               seg_final = (seg_index == (cnt_out - 16'd1));
      wire               seg_valid = beat_valid && cnt_valid && !seg_drop;
      wire               seg_last = beat_err || seg_final;
      wire               seg_room;
      wire               seg_take = seg_valid && seg_room;
      wire [        1:0] seg_count_unused;

      // segments leave through a register stage
      en_fifo #(
          .WIDTH(64 + 32 + 2),
          .DEPTH(2)
      ) u_seg (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(seg_valid),
          .in_ready(seg_room),
          .in_data({
            beat_err,
            seg_last,
            beat_err ? 32'd0 : seg_word[95:64],
            beat_err ? 64'd0 : seg_word[63:0]
          }),
          .out_valid(sgl_seg_valid[p]),
          .out_ready(sgl_seg_ready[p]),
          .out_data({
            sgl_seg_err[p], sgl_seg_last[p], sgl_seg_len[p*32+:32], sgl_seg_addr[p*64+:64]
          }),
          .count(seg_count_unused)
      );

      assign cnt_pop = seg_take && seg_last;
      assign beat_pop = (seg_take && (seg_last || (seg_entry == 2'd3))) || (seg_drop && beat_valid);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          seg_entry <= 2'd0;
          seg_index <= 16'd0;
          seg_drop  <= 1'b0;
        end else if (seg_take) begin
          if (seg_last) begin
            seg_entry <= 2'd0;
            seg_index <= 16'd0;
            seg_drop  <= beat_err && !beat_eop;
          end else begin
            seg_entry <= seg_entry + 2'd1;
            seg_index <= seg_index + 16'd1;
          end
        end else if (seg_drop && beat_valid && beat_eop) begin
          seg_drop <= 1'b0;
        end
      end
    end
  endgenerate

endmodule
