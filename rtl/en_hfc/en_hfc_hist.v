module en_hfc_hist #(
    parameter integer LANES = 16,
    parameter integer CNT_W = $clog2(LANES + 1)
) (
    input clk,
    input rst_n,

    input clear,

    // classified bytes
    input               in_valid,
    input [LANES*8-1:0] in_data,
    input [  CNT_W-1:0] in_bytes,
    input [  LANES-1:0] in_seq,
    input               in_last,

    output reg        done,
    output reg [16:0] lit_total,
    output reg [16:0] seq_total,

    // read out by rotation, symbol x at the head after x steps
    input          rot,
    output [179:0] head
);

  // verilator lint_off UNUSEDPARAM
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer LIT_STREAMS = EN_ARC_LIT_STREAMS;
  localparam integer SEQ_STREAMS = EN_ARC_SEQ_STREAMS;
  localparam integer LIT_SLOTS = LANES / LIT_STREAMS;
  localparam integer SEQ_SLOTS = LANES / SEQ_STREAMS;
  localparam integer LIT_W = 14;
  localparam integer SEQ_W = 15;
  localparam integer HEAD_W = 15;
  localparam integer RANK_W = $clog2(LANES);

  // input register
  reg               step_valid;
  reg [LANES*8-1:0] step_data;
  reg [  LANES-1:0] step_lit;
  reg [  LANES-1:0] step_seq;
  reg               step_last;
  integer lane;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid <= 1'b0;
      step_data  <= {LANES * 8{1'b0}};
      step_lit   <= {LANES{1'b0}};
      step_seq   <= {LANES{1'b0}};
      step_last  <= 1'b0;
    end else begin
      step_valid <= in_valid;
      if (in_valid) begin
        step_data <= in_data;
        step_last <= in_last;
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          step_lit[lane] <= (lane < in_bytes) && !in_seq[lane];
          step_seq[lane] <= (lane < in_bytes) && in_seq[lane];
        end
      end
    end
  end

  // compaction of each class in source order
  reg [RANK_W:0] lit_rank;
  reg [RANK_W:0] seq_rank;
  reg [     7:0] lit_pack  [0:LANES-1];
  reg [     7:0] seq_pack  [0:LANES-1];
  reg [RANK_W:0] lit_count;
  reg [RANK_W:0] seq_count;
  integer r;

  always @* begin
    lit_rank = {(RANK_W + 1) {1'b0}};
    seq_rank = {(RANK_W + 1) {1'b0}};
    for (r = 0; r < LANES; r = r + 1) begin
      lit_pack[r] = 8'd0;
      seq_pack[r] = 8'd0;
    end
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      for (r = 0; r < LANES; r = r + 1) begin
        if (step_lit[lane] && lit_rank == r[RANK_W:0]) lit_pack[r] = lit_pack[r] | step_data[lane*8+:8];
        if (step_seq[lane] && seq_rank == r[RANK_W:0]) seq_pack[r] = seq_pack[r] | step_data[lane*8+:8];
      end
      lit_rank = lit_rank + step_lit[lane];
      seq_rank = seq_rank + step_seq[lane];
    end
    lit_count = lit_rank;
    seq_count = seq_rank;
  end

  reg               pack_valid;
  reg [LANES*8-1:0] pack_lit;
  reg [LANES*8-1:0] pack_seq;
  reg [ RANK_W:0]   pack_lit_count;
  reg [ RANK_W:0]   pack_seq_count;
  reg [      2:0]   pack_lit_base;
  reg [      1:0]   pack_seq_base;
  reg               pack_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_valid     <= 1'b0;
      pack_lit       <= {LANES * 8{1'b0}};
      pack_seq       <= {LANES * 8{1'b0}};
      pack_lit_count <= {(RANK_W + 1) {1'b0}};
      pack_seq_count <= {(RANK_W + 1) {1'b0}};
      pack_lit_base  <= 3'd0;
      pack_seq_base  <= 2'd0;
      pack_last      <= 1'b0;
      lit_total   <= 17'd0;
      seq_total   <= 17'd0;
    end else if (clear) begin
      pack_valid   <= 1'b0;
      lit_total <= 17'd0;
      seq_total <= 17'd0;
    end else begin
      pack_valid <= step_valid;
      if (step_valid) begin
        for (r = 0; r < LANES; r = r + 1) begin
          pack_lit[r*8+:8] <= lit_pack[r];
          pack_seq[r*8+:8] <= seq_pack[r];
        end
        pack_lit_count <= lit_count;
        pack_seq_count <= seq_count;
        pack_lit_base  <= lit_total[2:0];
        pack_seq_base  <= seq_total[1:0];
        pack_last      <= step_last;
        lit_total   <= lit_total + {{(16 - RANK_W) {1'b0}}, lit_count};
        seq_total   <= seq_total + {{(16 - RANK_W) {1'b0}}, seq_count};
      end
    end
  end

  // stream slots, literal rank 8k + ((s - base) mod 8) feeds stream s in slot k
  localparam integer SLOT_COUNT = LIT_STREAMS * LIT_SLOTS + SEQ_STREAMS * SEQ_SLOTS;

  reg           slot_valid;
  reg           slot_last;
  reg [    7:0] slot_sym   [0:SLOT_COUNT-1];
  reg           slot_use   [0:SLOT_COUNT-1];

  // rank feeding each slot
  reg     [RANK_W:0] lit_pick [0:LIT_STREAMS*LIT_SLOTS-1];
  reg     [RANK_W:0] seq_pick [0:SEQ_STREAMS*SEQ_SLOTS-1];
  integer            s;
  integer            k;
  reg     [       2:0] lit_offset;
  reg     [       1:0] seq_offset;
  always @* begin
    for (s = 0; s < LIT_STREAMS; s = s + 1)
    for (k = 0; k < LIT_SLOTS; k = k + 1) begin
      lit_offset = s[2:0] - pack_lit_base;
      lit_pick[s*LIT_SLOTS+k] = {k[RANK_W-3:0], lit_offset};
    end
    for (s = 0; s < SEQ_STREAMS; s = s + 1)
    for (k = 0; k < SEQ_SLOTS; k = k + 1) begin
      seq_offset = s[1:0] - pack_seq_base;
      seq_pick[s*SEQ_SLOTS+k] = {k[RANK_W-2:0], seq_offset};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid <= 1'b0;
      slot_last  <= 1'b0;
      for (s = 0; s < SLOT_COUNT; s = s + 1) begin
        slot_sym[s] <= 8'd0;
        slot_use[s] <= 1'b0;
      end
    end else if (clear) begin
      slot_valid <= 1'b0;
      slot_last  <= 1'b0;
      for (s = 0; s < SLOT_COUNT; s = s + 1) slot_use[s] <= 1'b0;
    end else begin
      slot_valid <= pack_valid;
      slot_last  <= pack_valid && pack_last;
      for (s = 0; s < LIT_STREAMS * LIT_SLOTS; s = s + 1) begin
        slot_sym[s] <= pack_lit[lit_pick[s][RANK_W-1:0]*8+:8];
        slot_use[s] <= pack_valid && (lit_pick[s] < pack_lit_count);
      end
      for (s = 0; s < SEQ_STREAMS * SEQ_SLOTS; s = s + 1) begin
        slot_sym[LIT_STREAMS*LIT_SLOTS+s] <= pack_seq[seq_pick[s][RANK_W-1:0]*8+:8];
        slot_use[LIT_STREAMS*LIT_SLOTS+s] <= pack_valid && (seq_pick[s] < pack_seq_count);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) done <= 1'b0;
    else done <= slot_last && !clear;
  end

  // counters
  genvar gs;
  genvar gx;
  generate
    for (gs = 0; gs < LIT_STREAMS + SEQ_STREAMS; gs = gs + 1) begin : g_stream
      localparam integer WIDTH = gs < LIT_STREAMS ? LIT_W : SEQ_W;
      localparam integer SLOTS = gs < LIT_STREAMS ? LIT_SLOTS : SEQ_SLOTS;
      localparam integer FIRST = gs < LIT_STREAMS ? gs * LIT_SLOTS
          : LIT_STREAMS * LIT_SLOTS + (gs - LIT_STREAMS) * SEQ_SLOTS;
      for (gx = 0; gx < 256; gx = gx + 1) begin : g_sym
        reg [WIDTH-1:0] value;
        reg [      2:0] hits;
        integer slot;
        always @* begin
          hits = 3'd0;
          for (slot = 0; slot < SLOTS; slot = slot + 1)
          hits = hits + {2'd0, slot_use[FIRST+slot] && slot_sym[FIRST+slot] == gx};
        end
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) value <= {WIDTH{1'b0}};
          else if (clear) value <= {WIDTH{1'b0}};
          else if (rot) value <= g_sym[(gx+1)%256].value;
          else if (slot_valid) value <= value + {{(WIDTH - 3) {1'b0}}, hits};
        end
      end
      wire [HEAD_W-1:0] head_value;
      if (WIDTH < HEAD_W) begin : g_pad
        assign head_value = {{(HEAD_W - WIDTH) {1'b0}}, g_sym[0].value};
      end else begin : g_full
        assign head_value = g_sym[0].value;
      end
      assign head[gs*HEAD_W+:HEAD_W] = head_value;
    end
  endgenerate

endmodule
