module en_hfd_dec (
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
    output       chk_valid,
    output [3:0] chk_rej,

    // block start
    input  st_valid,
    output st_ready,
    input  st_drop,

    // stream words
    input  [ 11:0] sin_valid,
    output [ 11:0] sin_ready,
    input  [383:0] sin_data,
    input  [ 35:0] sin_bytes,
    input  [ 11:0] sin_last,

    // symbols
    output [ 7:0] lit_valid,
    input  [ 7:0] lit_ready,
    output [63:0] lit_sym,
    output [ 3:0] seq_valid,
    input  [ 3:0] seq_ready,
    output [31:0] seq_sym,

    // result
    input            flush,
    output reg       dec_valid,
    output reg [3:0] dec_rej
);

  // verilator lint_off UNUSEDPARAM
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer LIT = EN_ARC_LIT_STREAMS;
  localparam integer SEQ = EN_ARC_SEQ_STREAMS;
  localparam integer STREAMS = EN_ARC_STREAMS;
  localparam integer TOTAL_W = 17;
  localparam integer COUNT_W = 15;

  reg dec_active;

  wire head_ready;
  wire [TOTAL_W-1:0] head_lit_total;
  wire [TOTAL_W-1:0] head_seq_total;
  wire [131:0] lit_limits;
  wire [87:0] lit_bases;
  wire [63:0] lit_index;
  wire [63:0] lit_table_sym;
  wire [131:0] seq_limits;
  wire [87:0] seq_bases;
  wire [31:0] seq_index;
  wire [31:0] seq_table_sym;
  wire [STREAMS-1:0] sym_busy;
  wire [4*STREAMS-1:0] sym_rej;

  wire st_take = st_valid && st_ready;
  wire start = st_take && !st_drop;
  wire finish = dec_active && (sym_busy == {STREAMS{1'b0}});
  wire head_release = (st_take && st_drop) || finish;
  wire dec_flush = flush && dec_active;

  assign st_ready = head_ready && !dec_active;

  // result of all twelve streams, SHORT ahead of LEFTOVER
  reg any_short;
  reg any_leftover;
  integer i;

  always @(*) begin
    any_short = 1'b0;
    any_leftover = 1'b0;
    for (i = 0; i < STREAMS; i = i + 1) begin
      any_short = any_short || (sym_rej[4*i+:4] == EN_HFD_REJ_SHORT);
      any_leftover = any_leftover || (sym_rej[4*i+:4] == EN_HFD_REJ_LEFTOVER);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_active <= 1'b0;
      dec_valid <= 1'b0;
      dec_rej <= EN_HFD_REJ_NONE;
    end else begin
      dec_valid <= finish;
      if (start) dec_active <= 1'b1;
      else if (finish) dec_active <= 1'b0;
      if (finish) begin
        dec_rej <= any_short ? EN_HFD_REJ_SHORT : any_leftover ? EN_HFD_REJ_LEFTOVER : EN_HFD_REJ_NONE;
      end
    end
  end

  en_hfd_table u_table (
      .clk           (clk),
      .rst_n         (rst_n),
      .ld_valid      (ld_valid),
      .ld_ready      (ld_ready),
      .ld_data       (ld_data),
      .ld_last       (ld_last),
      .ld_lit_total  (ld_lit_total),
      .ld_seq_total  (ld_seq_total),
      .chk_valid     (chk_valid),
      .chk_rej       (chk_rej),
      .head_ready    (head_ready),
      .head_release  (head_release),
      .head_lit_total(head_lit_total),
      .head_seq_total(head_seq_total),
      .lit_limits    (lit_limits),
      .lit_bases     (lit_bases),
      .lit_index     (lit_index),
      .lit_sym       (lit_table_sym),
      .seq_limits    (seq_limits),
      .seq_bases     (seq_bases),
      .seq_index     (seq_index),
      .seq_sym       (seq_table_sym)
  );

  genvar s;
  generate
    for (s = 0; s < LIT; s = s + 1) begin : g_lit
      localparam integer ROUND = LIT - 1 - s;
      // verilator lint_off UNUSEDSIGNAL
      wire [  TOTAL_W:0] sum = {1'b0, head_lit_total} + ROUND[TOTAL_W:0];
      // verilator lint_on UNUSEDSIGNAL
      wire [COUNT_W-1:0] count = sum[TOTAL_W:3];

      en_hfd_sym #(
          .COUNT_W(COUNT_W)
      ) u_sym (
          .clk        (clk),
          .rst_n      (rst_n),
          .start      (start),
          .start_count(count),
          .flush      (dec_flush),
          .busy       (sym_busy[s]),
          .rej        (sym_rej[4*s+:4]),
          .limits     (lit_limits),
          .bases      (lit_bases),
          .rd_index   (lit_index[8*s+:8]),
          .rd_sym     (lit_table_sym[8*s+:8]),
          .sin_valid  (sin_valid[s]),
          .sin_ready  (sin_ready[s]),
          .sin_data   (sin_data[32*s+:32]),
          .sin_bytes  (sin_bytes[3*s+:3]),
          .sin_last   (sin_last[s]),
          .out_valid  (lit_valid[s]),
          .out_ready  (lit_ready[s]),
          .out_sym    (lit_sym[8*s+:8])
      );
    end

    for (s = 0; s < SEQ; s = s + 1) begin : g_seq
      localparam integer ROUND = SEQ - 1 - s;
      // verilator lint_off UNUSEDSIGNAL
      wire [  TOTAL_W:0] sum = {1'b0, head_seq_total} + ROUND[TOTAL_W:0];
      // verilator lint_on UNUSEDSIGNAL
      wire [COUNT_W-1:0] count = sum[COUNT_W+1:2];

      en_hfd_sym #(
          .COUNT_W(COUNT_W)
      ) u_sym (
          .clk        (clk),
          .rst_n      (rst_n),
          .start      (start),
          .start_count(count),
          .flush      (dec_flush),
          .busy       (sym_busy[LIT+s]),
          .rej        (sym_rej[4*(LIT+s)+:4]),
          .limits     (seq_limits),
          .bases      (seq_bases),
          .rd_index   (seq_index[8*s+:8]),
          .rd_sym     (seq_table_sym[8*s+:8]),
          .sin_valid  (sin_valid[LIT+s]),
          .sin_ready  (sin_ready[LIT+s]),
          .sin_data   (sin_data[32*(LIT+s)+:32]),
          .sin_bytes  (sin_bytes[3*(LIT+s)+:3]),
          .sin_last   (sin_last[LIT+s]),
          .out_valid  (seq_valid[s]),
          .out_ready  (seq_ready[s]),
          .out_sym    (seq_sym[8*s+:8])
      );
    end
  endgenerate

endmodule
