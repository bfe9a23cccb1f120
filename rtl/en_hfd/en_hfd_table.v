module en_hfd_table (
    input clk,
    input rst_n,

    // code lengths of one block
    input          ld_valid,
    output         ld_ready,
    input  [255:0] ld_data,
    input          ld_last,
    input  [ 16:0] ld_lit_total,
    input  [ 16:0] ld_seq_total,

    // code checks
    output reg       chk_valid,
    output reg [3:0] chk_rej,

    // oldest bank
    output        head_ready,
    input         head_release,
    output [16:0] head_lit_total,
    output [16:0] head_seq_total,

    // literal table of the oldest bank
    output [131:0] lit_limits,
    output [ 87:0] lit_bases,
    input  [ 63:0] lit_index,
    output [ 63:0] lit_sym,

    // sequence table of the oldest bank
    output [131:0] seq_limits,
    output [ 87:0] seq_bases,
    input  [ 31:0] seq_index,
    output [ 31:0] seq_sym
);

  // verilator lint_off UNUSEDPARAM
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer TOTAL_W = 17;
  localparam integer WORDS = 8;
  localparam [3:0] LAST_STEP = EN_ARC_MAXLEN[3:0];

  localparam [2:0] ST_LOAD = 3'd0;
  localparam [2:0] ST_COUNT = 3'd1;
  localparam [2:0] ST_CHECK = 3'd2;
  localparam [2:0] ST_PREFIX = 3'd3;
  localparam [2:0] ST_PLACE = 3'd4;
  localparam [2:0] ST_COUNT_END = 3'd5;
  localparam [2:0] ST_PLACE_END = 3'd6;

  reg [2:0] table_state;
  reg [2:0] table_word;
  reg [7:0] table_sym;
  reg [3:0] table_step;
  reg table_load_bank;
  reg table_head_bank;
  reg [1:0] table_full;
  reg [1:0] table_built;
  reg [TOTAL_W-1:0] table_lit_total[0:1];
  reg [TOTAL_W-1:0] table_seq_total[0:1];
  reg [255:0] table_len[0:WORDS-1];

  wire [3:0] lit_rej;
  wire [3:0] seq_rej;

  wire ld_take = ld_valid && ld_ready;
  wire load_done = ld_take && ld_last;
  wire sym_last = (table_sym == 8'hff);
  wire build_bank = ~table_load_bank;

  assign ld_ready = (table_state == ST_LOAD) && !table_full[table_load_bank];
  assign head_ready = table_built[table_head_bank];
  assign head_lit_total = table_lit_total[table_head_bank];
  assign head_seq_total = table_seq_total[table_head_bank];

  // build sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_state <= ST_LOAD;
      table_word <= 3'd0;
      table_sym <= 8'd0;
      table_step <= 4'd1;
      table_load_bank <= 1'b0;
      table_head_bank <= 1'b0;
      table_full <= 2'b00;
      table_built <= 2'b00;
      chk_valid <= 1'b0;
      chk_rej <= EN_HFD_REJ_NONE;
    end else begin
      chk_valid <= (table_state == ST_CHECK);
      case (table_state)
        ST_LOAD: begin
          if (ld_take) table_word <= table_word + 1'b1;
          if (load_done) begin
            table_word <= 3'd0;
            table_full[table_load_bank] <= 1'b1;
            table_load_bank <= ~table_load_bank;
            table_state <= ST_COUNT;
          end
        end
        ST_COUNT: begin
          table_sym <= table_sym + 1'b1;
          if (sym_last) table_state <= ST_COUNT_END;
        end
        ST_COUNT_END: begin
          table_state <= ST_CHECK;
        end
        ST_CHECK: begin
          chk_rej <= (lit_rej == EN_HFD_REJ_NONE || (seq_rej != EN_HFD_REJ_NONE && seq_rej < lit_rej)) ?
                     seq_rej : lit_rej;
          table_step <= 4'd1;
          table_state <= ST_PREFIX;
        end
        ST_PREFIX: begin
          table_step <= table_step + 1'b1;
          if (table_step == LAST_STEP) table_state <= ST_PLACE;
        end
        ST_PLACE: begin
          table_sym <= table_sym + 1'b1;
          if (sym_last) table_state <= ST_PLACE_END;
        end
        default: begin
          table_built[build_bank] <= 1'b1;
          table_state <= ST_LOAD;
        end
      endcase

      if (head_release) begin
        table_full[table_head_bank] <= 1'b0;
        table_built[table_head_bank] <= 1'b0;
        table_head_bank <= ~table_head_bank;
      end
    end
  end

  // lengths and totals
  always @(posedge clk) begin
    if (ld_take) table_len[table_word] <= ld_data;
    if (ld_take && table_word == 3'd0) begin
      table_lit_total[table_load_bank] <= ld_lit_total;
      table_seq_total[table_load_bank] <= ld_seq_total;
    end
  end

  // length read, registered ahead of the class updates
  wire [255:0] lit_word = table_len[{1'b0, table_sym[7:6]}];
  wire [255:0] seq_word = table_len[{1'b1, table_sym[7:6]}];
  reg table_count_s1;
  reg table_place_s1;
  reg [7:0] table_sym_s1;
  reg [3:0] table_lit_len_s1;
  reg [3:0] table_seq_len_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_count_s1 <= 1'b0;
      table_place_s1 <= 1'b0;
    end else begin
      table_count_s1 <= (table_state == ST_COUNT);
      table_place_s1 <= (table_state == ST_PLACE);
    end
  end

  always @(posedge clk) begin
    table_sym_s1 <= table_sym;
    table_lit_len_s1 <= lit_word[4*table_sym[5:0]+:4];
    table_seq_len_s1 <= seq_word[4*table_sym[5:0]+:4];
  end

  wire build_clear = load_done;
  wire build_prefix = (table_state == ST_PREFIX);

  en_hfd_table_class #(
      .PORTS(EN_ARC_LIT_STREAMS)
  ) u_lit (
      .clk         (clk),
      .rst_n       (rst_n),
      .build_clear (build_clear),
      .build_count (table_count_s1),
      .build_prefix(build_prefix),
      .build_place (table_place_s1),
      .build_bank  (build_bank),
      .build_step  (table_step),
      .build_len   (table_lit_len_s1),
      .build_sym   (table_sym_s1),
      .total_zero  (table_lit_total[build_bank] == {TOTAL_W{1'b0}}),
      .check_rej   (lit_rej),
      .rd_bank     (table_head_bank),
      .rd_limits   (lit_limits),
      .rd_bases    (lit_bases),
      .rd_index    (lit_index),
      .rd_sym      (lit_sym)
  );

  en_hfd_table_class #(
      .PORTS(EN_ARC_SEQ_STREAMS)
  ) u_seq (
      .clk         (clk),
      .rst_n       (rst_n),
      .build_clear (build_clear),
      .build_count (table_count_s1),
      .build_prefix(build_prefix),
      .build_place (table_place_s1),
      .build_bank  (build_bank),
      .build_step  (table_step),
      .build_len   (table_seq_len_s1),
      .build_sym   (table_sym_s1),
      .total_zero  (table_seq_total[build_bank] == {TOTAL_W{1'b0}}),
      .check_rej   (seq_rej),
      .rd_bank     (table_head_bank),
      .rd_limits   (seq_limits),
      .rd_bases    (seq_bases),
      .rd_index    (seq_index),
      .rd_sym      (seq_sym)
  );

endmodule
