module en_hfd_sym #(
    parameter integer COUNT_W = 15
) (
    input clk,
    input rst_n,

    // block control
    input                start,
    input  [COUNT_W-1:0] start_count,
    input                flush,
    output               busy,
    output [        3:0] rej,

    // canonical code of the class
    input  [131:0] limits,
    input  [ 87:0] bases,
    output [  7:0] rd_index,
    input  [  7:0] rd_sym,

    // stream words
    input         sin_valid,
    output        sin_ready,
    input  [31:0] sin_data,
    input  [ 2:0] sin_bytes,
    input         sin_last,

    // symbols
    output       out_valid,
    input        out_ready,
    output [7:0] out_sym
);

  // verilator lint_off UNUSEDPARAM
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer MAXLEN = EN_ARC_MAXLEN;
  localparam integer LIMIT_W = MAXLEN + 1;
  localparam integer LEN_W = 4;
  localparam integer RING_W = 64;
  localparam integer PTR_W = 6;
  localparam integer AVAIL_W = 7;
  localparam integer DEPTH = 4;
  localparam integer CREDIT_W = 3;
  localparam [AVAIL_W-1:0] WORD_BITS = 7'd32;
  localparam [AVAIL_W-1:0] PEEK_BITS = MAXLEN[AVAIL_W-1:0];
  localparam [AVAIL_W-1:0] BYTE_BITS = 7'd8;
  localparam integer PEEK_TOP = RING_W + MAXLEN - 1;
  localparam [CREDIT_W-1:0] CREDITS = DEPTH[CREDIT_W-1:0];

  reg sym_busy;
  reg sym_open;
  reg sym_fail;
  reg sym_extra;
  reg sym_flushed;
  reg [COUNT_W-1:0] sym_left;
  reg [PTR_W-1:0] sym_ptr;
  reg [AVAIL_W-1:0] sym_avail;
  reg sym_wslot;
  reg [RING_W-1:0] sym_ring;
  reg [CREDIT_W-1:0] sym_credit;
  reg [3:0] sym_rej;

  // peek window, zero beyond the bits held
  wire [RING_W+MAXLEN-1:0] ring_ext = {sym_ring, sym_ring[RING_W-1-:MAXLEN]};
  wire avail_full = (sym_avail >= PEEK_BITS);
  wire [MAXLEN-1:0] peek_mask = avail_full ? {MAXLEN{1'b1}} : ~({MAXLEN{1'b1}} >> sym_avail);
  wire [MAXLEN-1:0] peek = ring_ext[PEEK_TOP-{26'd0, sym_ptr}-:MAXLEN] & peek_mask;

  // canonical compare against the left-aligned limits
  wire [MAXLEN:1] below;
  wire [MAXLEN:1] hit;
  wire [LEN_W-1:0] hit_len[1:MAXLEN];
  wire [7:0] hit_index[1:MAXLEN];

  genvar len;
  generate
    for (len = 1; len <= MAXLEN; len = len + 1) begin : g_len
      // only the low byte of the code reaches the table index
      // verilator lint_off UNUSEDSIGNAL
      wire [MAXLEN-1:0] code = peek >> (MAXLEN - len);
      // verilator lint_on UNUSEDSIGNAL
      assign below[len] = ({1'b0, peek} < limits[(len-1)*LIMIT_W+:LIMIT_W]);
      if (len == 1) begin : g_first
        assign hit[len] = below[len];
      end else begin : g_next
        assign hit[len] = below[len] && !(|below[len-1:1]);
      end
      assign hit_len[len]   = hit[len] ? len : {LEN_W{1'b0}};
      assign hit_index[len] = hit[len] ? bases[(len-1)*8+:8] + code[7:0] : 8'd0;
    end
  endgenerate

  reg     [LEN_W-1:0] code_len;
  reg     [      7:0] code_index;
  integer             i;

  always @(*) begin
    code_len   = {LEN_W{1'b0}};
    code_index = 8'd0;
    for (i = 1; i <= MAXLEN; i = i + 1) begin
      code_len   = code_len | hit_len[i];
      code_index = code_index | hit_index[i];
    end
  end

  // one symbol per cycle
  wire credit_ok = (sym_credit < CREDITS);
  wire can_decode = sym_fail || avail_full || !sym_open;
  wire fire = sym_busy && !sym_flushed && (sym_left != {COUNT_W{1'b0}}) && credit_ok && can_decode;
  wire code_bad = !below[MAXLEN] || (!sym_open && {3'd0, code_len} > sym_avail);
  wire consume = fire && !sym_fail && !code_bad;

  // words are taken while there is room, and dropped once nothing more is decoded
  wire drain = sym_fail || sym_flushed || (sym_left == {COUNT_W{1'b0}});
  wire take = sin_valid && sin_ready;
  wire fill = take && !drain;
  wire [AVAIL_W-1:0] fill_bits = fill ? {1'b0, sin_bytes, 3'b000} : {AVAIL_W{1'b0}};
  wire [AVAIL_W-1:0] used_bits = consume ? {3'd0, code_len} : {AVAIL_W{1'b0}};

  assign sin_ready = sym_busy && sym_open && (drain || sym_avail <= WORD_BITS);

  // output pipeline
  reg sym_valid_s1;
  reg sym_zero_s1;
  reg [7:0] sym_index_s1;
  reg sym_valid_s2;
  reg [7:0] sym_data_s2;

  wire fifo_valid;
  wire fifo_ready = out_ready || sym_flushed;
  wire pop = fifo_valid && fifo_ready;
  // verilator lint_off UNUSEDSIGNAL
  // the credits keep the fifo from filling
  wire fifo_in_ready;
  wire [$clog2(DEPTH+1)-1:0] fifo_count;
  // verilator lint_on UNUSEDSIGNAL

  wire finish = sym_busy && !sym_open && (sym_left == {COUNT_W{1'b0}} || sym_flushed) &&
                (sym_credit == {CREDIT_W{1'b0}});
  wire leftover = sym_extra || (sym_avail >= BYTE_BITS) || (peek != {MAXLEN{1'b0}});

  assign busy = sym_busy;
  assign rej = sym_rej;
  assign rd_index = sym_index_s1;
  assign out_valid = fifo_valid && !sym_flushed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_busy <= 1'b0;
      sym_open <= 1'b0;
      sym_fail <= 1'b0;
      sym_extra <= 1'b0;
      sym_flushed <= 1'b0;
      sym_left <= {COUNT_W{1'b0}};
      sym_ptr <= {PTR_W{1'b0}};
      sym_avail <= {AVAIL_W{1'b0}};
      sym_wslot <= 1'b0;
      sym_credit <= {CREDIT_W{1'b0}};
      sym_rej <= EN_HFD_REJ_NONE;
      sym_valid_s1 <= 1'b0;
      sym_valid_s2 <= 1'b0;
    end else begin
      sym_valid_s1 <= fire;
      sym_valid_s2 <= sym_valid_s1;
      if (fire != pop) sym_credit <= fire ? sym_credit + 1'b1 : sym_credit - 1'b1;

      if (start) begin
        sym_busy <= 1'b1;
        sym_open <= (start_count != {COUNT_W{1'b0}});
        sym_fail <= 1'b0;
        sym_extra <= 1'b0;
        sym_flushed <= 1'b0;
        sym_left <= start_count;
        sym_ptr <= {PTR_W{1'b0}};
        sym_avail <= {AVAIL_W{1'b0}};
        sym_wslot <= 1'b0;
        sym_rej <= EN_HFD_REJ_NONE;
      end else begin
        if (fire) sym_left <= sym_left - 1'b1;
        if (fire && code_bad) sym_fail <= 1'b1;
        if (consume) sym_ptr <= sym_ptr + {2'd0, code_len};
        sym_avail <= sym_avail - used_bits + fill_bits;
        if (fill) sym_wslot <= ~sym_wslot;
        if (take && sin_last) sym_open <= 1'b0;
        if (take && sym_left == {COUNT_W{1'b0}}) sym_extra <= 1'b1;
        if (flush && sym_busy) sym_flushed <= 1'b1;
        if (finish) begin
          sym_busy <= 1'b0;
          sym_rej <= sym_fail ? EN_HFD_REJ_SHORT : leftover ? EN_HFD_REJ_LEFTOVER : EN_HFD_REJ_NONE;
        end
      end
    end
  end

  // symbol lookup after the loop
  always @(posedge clk) begin
    if (fill && sym_wslot) sym_ring[RING_W/2-1:0] <= sin_data;
    if (fill && !sym_wslot) sym_ring[RING_W-1:RING_W/2] <= sin_data;
    if (fire) begin
      sym_index_s1 <= code_index;
      sym_zero_s1  <= sym_fail || code_bad;
    end
    if (sym_valid_s1) sym_data_s2 <= sym_zero_s1 ? 8'd0 : rd_sym;
  end

  en_fifo #(
      .WIDTH(8),
      .DEPTH(DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sym_valid_s2),
      .in_ready (fifo_in_ready),
      .in_data  (sym_data_s2),
      .out_valid(fifo_valid),
      .out_ready(fifo_ready),
      .out_data (out_sym),
      .count    (fifo_count)
  );

endmodule
