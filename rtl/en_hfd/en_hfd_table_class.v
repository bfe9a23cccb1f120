module en_hfd_table_class #(
    parameter integer PORTS = 8
) (
    input clk,
    input rst_n,

    // build steps, one symbol or one length per cycle
    input        build_clear,
    input        build_count,
    input        build_prefix,
    input        build_place,
    input        build_bank,
    input  [3:0] build_step,
    input  [3:0] build_len,
    input  [7:0] build_sym,
    input        total_zero,
    output [3:0] check_rej,

    // decode side, bank of the block being decoded
    input                rd_bank,
    output [  11*12-1:0] rd_limits,
    output [   11*8-1:0] rd_bases,
    input  [8*PORTS-1:0] rd_index,
    output [8*PORTS-1:0] rd_sym
);

  // verilator lint_off UNUSEDPARAM
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer MAXLEN = EN_ARC_MAXLEN;
  localparam integer LIMIT_W = MAXLEN + 1;
  localparam integer LIMITS_W = MAXLEN * LIMIT_W;
  localparam integer BASES_W = MAXLEN * 8;
  localparam integer COUNT_W = 9;
  localparam integer KRAFT_W = 20;
  localparam integer CODE_W = 13;
  localparam [KRAFT_W-1:0] KRAFT_FULL = 20'd2048;
  localparam [3:0] LEN_LONG = 4'd12;

  integer               i;

  // histogram of the lengths
  reg     [COUNT_W-1:0] class_count                                                          [0:15];
  reg     [COUNT_W-1:0] class_symbols;
  reg     [KRAFT_W-1:0] class_kraft;
  reg                   class_long;

  wire                  len_coded = (build_len != 4'd0) && (build_len < LEN_LONG);
  wire    [KRAFT_W-1:0] len_weight = len_coded ? (KRAFT_FULL >> build_len) : {KRAFT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < 16; i = i + 1) class_count[i] <= {COUNT_W{1'b0}};
      class_symbols <= {COUNT_W{1'b0}};
      class_kraft   <= {KRAFT_W{1'b0}};
      class_long    <= 1'b0;
    end else if (build_clear) begin
      for (i = 0; i < 16; i = i + 1) class_count[i] <= {COUNT_W{1'b0}};
      class_symbols <= {COUNT_W{1'b0}};
      class_kraft   <= {KRAFT_W{1'b0}};
      class_long    <= 1'b0;
    end else if (build_count) begin
      class_count[build_len] <= class_count[build_len] + 1'b1;
      if (build_len != 4'd0) class_symbols <= class_symbols + 1'b1;
      if (build_len >= LEN_LONG) class_long <= 1'b1;
      class_kraft <= class_kraft + len_weight;
    end
  end

  // code checks
  wire bad_lengths = class_long || (total_zero != (class_symbols == {COUNT_W{1'b0}}));
  wire oversub = class_kraft > KRAFT_FULL;
  wire incomplete = (class_kraft < KRAFT_FULL) &&
                    ((class_symbols > 9'd1) || (class_symbols == 9'd1 && class_count[1] != 9'd1));

  assign check_rej = bad_lengths ? EN_HFD_REJ_LENGTHS :
                     oversub ? EN_HFD_REJ_OVERSUB :
                     incomplete ? EN_HFD_REJ_INCOMPLETE : EN_HFD_REJ_NONE;

  // first codeword and first position per length
  reg  [    CODE_W-1:0] class_code;
  reg  [   COUNT_W-1:0] class_offset;
  reg  [2*LIMITS_W-1:0] class_limits;
  reg  [ 2*BASES_W-1:0] class_bases;

  wire [   COUNT_W-1:0] step_count = class_count[build_step];
  wire [    CODE_W-1:0] code_end = class_code + {{(CODE_W - COUNT_W) {1'b0}}, step_count};
  wire [   LIMIT_W-1:0] step_limit = code_end[LIMIT_W-1:0] << (4'd11 - build_step);
  wire [           7:0] step_base = class_offset[7:0] - class_code[7:0];
  // slot of the length in both banks, 0 to 10 in bank 0 and 11 to 21 in bank 1
  wire [           4:0] step_slot = {1'b0, build_step} + (build_bank ? 5'd10 : 5'd31);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_code   <= {CODE_W{1'b0}};
      class_offset <= {COUNT_W{1'b0}};
    end else if (build_clear) begin
      class_code   <= {CODE_W{1'b0}};
      class_offset <= {COUNT_W{1'b0}};
    end else if (build_prefix) begin
      class_code   <= code_end << 1;
      class_offset <= class_offset + step_count;
    end
  end

  // next position per length
  reg [7:0] class_next[0:15];

  // a zero-length symbol is skipped, and a length over 11 only occurs in a rejected block
  wire place_write = build_place && len_coded;
  wire [3:0] place_len = len_coded ? build_len : 4'd1;
  wire [7:0] place_pos = class_next[place_len];

  always @(posedge clk) begin
    if (build_prefix) begin
      class_limits[step_slot*LIMIT_W+:LIMIT_W] <= step_limit;
      class_bases[step_slot*8+:8] <= step_base;
      for (i = 1; i <= MAXLEN; i = i + 1) begin
        if ({28'd0, build_step} == i) class_next[i] <= class_offset[7:0];
      end
    end else if (place_write) begin
      class_next[place_len] <= place_pos + 1'b1;
    end
  end

  // symbols sorted by length and value, both banks
  reg [7:0] class_sym[0:511];

  always @(posedge clk) begin
    if (place_write) class_sym[{build_bank, place_pos}] <= build_sym;
  end

  assign rd_limits = rd_bank ? class_limits[LIMITS_W+:LIMITS_W] : class_limits[0+:LIMITS_W];
  assign rd_bases  = rd_bank ? class_bases[BASES_W+:BASES_W] : class_bases[0+:BASES_W];

  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      assign rd_sym[8*port+:8] = class_sym[{rd_bank, rd_index[8*port+:8]}];
    end
  endgenerate

endmodule
