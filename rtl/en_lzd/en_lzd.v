module en_lzd (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         lblk_valid,
    output wire         lblk_ready,
    input  wire [ 16:0] lblk_clen,
    input  wire [ 16:0] lblk_ulen,
    input  wire         ldin_valid,
    output wire         ldin_ready,
    input  wire [255:0] ldin_data,
    // verilator lint_off UNUSEDSIGNAL
    // the payload length comes from lblk_clen, so the byte count of a word is not needed
    input  wire [  5:0] ldin_bytes,
    // verilator lint_on UNUSEDSIGNAL
    input  wire         ldin_last,
    output wire         ldout_valid,
    input  wire         ldout_ready,
    output wire [255:0] ldout_data,
    output wire [  5:0] ldout_bytes,
    output wire         ldout_last,
    output wire [  2:0] ldout_err
);

  // block state
  reg bk_run;
  reg bk_ready;
  reg [16:0] bk_clen;
  reg [16:0] bk_ulen;

  // the units start in the cycle the block is taken and load its lengths from the port
  wire bk_take = lblk_valid && bk_ready;
  wire bk_start = bk_take;
  wire [16:0] bk_clen_now = bk_take ? lblk_clen : bk_clen;
  wire [16:0] bk_ulen_now = bk_take ? lblk_ulen : bk_ulen;

  wire in_done;
  wire parse_done;
  wire lit_closed;
  wire ext_need;
  wire hist_done;
  wire hist_free;

  // the next block is taken once this one is decoded, while its output may still drain
  wire        bk_finish = bk_run && in_done && parse_done && lit_closed && hist_done &&
      hist_free && !ext_need;

  assign lblk_ready = bk_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_run      <= 1'b0;
      bk_ready    <= 1'b0;
    end else if (bk_take) begin
      bk_run      <= 1'b1;
      bk_ready    <= 1'b0;
    end else if (bk_run) begin
      if (bk_finish) begin
        bk_run   <= 1'b0;
        bk_ready <= 1'b1;
      end
    end else begin
      bk_ready <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (bk_take) begin
      bk_clen <= lblk_clen;
      bk_ulen <= lblk_ulen;
    end
  end

  // input words
  wire [11:0] in_words;
  wire [ 8:0] view_pos;
  wire [511:0] parse_view;
  wire [3:0] ext_word;
  wire [511:0] ext_data;
  wire [11:0] ext_need_word;
  wire [11:0] parse_word;
  wire [ 11:0] in_free = parse_done ? (ext_need ? ext_need_word : in_words) :
      (ext_need && ext_need_word < parse_word) ? ext_need_word : parse_word;

  // the free point and the drop decision reach ldin_ready a cycle late, which only holds back room
  reg [11:0] in_retire;
  reg in_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_retire <= 12'd0;
      in_drop   <= 1'b0;
    end else if (bk_start) begin
      in_retire <= 12'd0;
      in_drop   <= 1'b0;
    end else begin
      in_retire <= in_free;
      in_drop   <= parse_done && !ext_need;
    end
  end

  en_lzd_in u_in (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (bk_start),
      .busy       (bk_run),
      .drop       (in_drop),
      .ldin_valid (ldin_valid),
      .ldin_ready (ldin_ready),
      .ldin_data  (ldin_data),
      .ldin_last  (ldin_last),
      .retire_word(in_retire),
      .in_words   (in_words),
      .in_done    (in_done),
      .parse_pos  (view_pos),
      .parse_view (parse_view),
      .ext_word   (ext_word),
      .ext_data   (ext_data)
  );

  // parser
  wire [  3:0] seg_valid;
  wire         seg_ready;
  wire [151:0] seg_data;
  wire         run_valid;
  wire         run_ready;
  wire [ 68:0] run_data;

  en_lzd_parse u_parse (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (bk_start),
      .clen       (bk_clen_now),
      .ulen       (bk_ulen_now),
      .in_words   (in_words),
      .parse_word (parse_word),
      .view_pos   (view_pos),
      .parse_view (parse_view),
      .seg_valid  (seg_valid),
      .seg_ready  (seg_ready),
      .seg_data   (seg_data),
      .run_valid  (run_valid),
      .run_ready  (run_ready),
      .run_data   (run_data),
      .parse_done (parse_done)
  );

  // literal stream
  wire [ 11:0] lit_rd_word;
  wire [511:0] lit_win;
  wire [ 16:0] lit_avail;
  wire         lit_discard;

  en_lzd_lit u_lit (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (bk_start),
      .run_valid    (run_valid),
      .run_ready    (run_ready),
      .run_data     (run_data),
      .in_words     (in_words),
      .ext_word     (ext_word),
      .ext_data     (ext_data),
      .ext_need     (ext_need),
      .ext_need_word(ext_need_word),
      .lit_rd_word  (lit_rd_word),
      .lit_win      (lit_win),
      .lit_avail    (lit_avail),
      .lit_discard  (lit_discard),
      .lit_closed   (lit_closed)
  );

  // passes
  wire        pass_valid;
  wire        pass_ready;
  wire [12:0] pass_lane;
  wire [ 3:0] pass_js;
  wire [ 4:0] pass_je;
  wire        pass_m1v;
  wire [ 3:0] pass_m1j;
  wire [ 4:0] pass_m1c;
  wire [15:0] pass_m1off;
  wire        pass_m2v;
  wire [ 3:0] pass_m2j;
  wire [ 4:0] pass_m2c;
  wire [15:0] pass_m2off;
  wire [16:0] pass_lit;
  wire [ 4:0] pass_nlit;
  wire        pass_end;
  wire [ 2:0] pass_err;

  en_lzd_plan u_plan (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (bk_start),
      .seg_valid (seg_valid),
      .seg_ready (seg_ready),
      .seg_data  (seg_data),
      .pass_ready(pass_ready),
      .pass_valid(pass_valid),
      .pass_lane (pass_lane),
      .pass_js   (pass_js),
      .pass_je   (pass_je),
      .pass_m1v  (pass_m1v),
      .pass_m1j  (pass_m1j),
      .pass_m1c  (pass_m1c),
      .pass_m1off(pass_m1off),
      .pass_m2v  (pass_m2v),
      .pass_m2j  (pass_m2j),
      .pass_m2c  (pass_m2c),
      .pass_m2off(pass_m2off),
      .pass_lit  (pass_lit),
      .pass_nlit (pass_nlit),
      .pass_end  (pass_end),
      .pass_err  (pass_err)
  );

  // byte sources
  wire        sel_valid;
  wire        sel_ready;
  wire [12:0] sel_lane;
  wire [ 3:0] sel_js;
  wire [ 4:0] sel_je;
  wire [16:0] sel_lit;
  wire [ 4:0] sel_nlit;
  wire        sel_end;
  wire [ 2:0] sel_err;
  wire [31:0] sel_src;
  wire [95:0] sel_idx;
  wire [10:0] sel_row1;
  wire [10:0] sel_row2;
  wire [ 3:0] sel_ram;
  wire        sel_conflict;

  en_lzd_sel u_sel (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (bk_start),
      .pass_valid  (pass_valid),
      .pass_ready  (pass_ready),
      .pass_lane   (pass_lane),
      .pass_js     (pass_js),
      .pass_je     (pass_je),
      .pass_m1v    (pass_m1v),
      .pass_m1j    (pass_m1j),
      .pass_m1c    (pass_m1c),
      .pass_m1off  (pass_m1off),
      .pass_m2v    (pass_m2v),
      .pass_m2j    (pass_m2j),
      .pass_m2c    (pass_m2c),
      .pass_m2off  (pass_m2off),
      .pass_lit    (pass_lit),
      .pass_nlit   (pass_nlit),
      .pass_end    (pass_end),
      .pass_err    (pass_err),
      .sel_ready   (sel_ready),
      .sel_valid   (sel_valid),
      .sel_lane    (sel_lane),
      .sel_js      (sel_js),
      .sel_je      (sel_je),
      .sel_lit     (sel_lit),
      .sel_nlit    (sel_nlit),
      .sel_end     (sel_end),
      .sel_err     (sel_err),
      .sel_src     (sel_src),
      .sel_idx     (sel_idx),
      .sel_row1    (sel_row1),
      .sel_row2    (sel_row2),
      .sel_ram     (sel_ram),
      .sel_conflict(sel_conflict)
  );

  // history and drain
  en_lzd_hist u_hist (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (bk_start),
      .ulen        (bk_ulen_now),
      .in_done     (in_done),
      .sel_valid   (sel_valid),
      .sel_ready   (sel_ready),
      .sel_lane    (sel_lane),
      .sel_js      (sel_js),
      .sel_je      (sel_je),
      .sel_lit     (sel_lit),
      .sel_nlit    (sel_nlit),
      .sel_end     (sel_end),
      .sel_err     (sel_err),
      .sel_src     (sel_src),
      .sel_idx     (sel_idx),
      .sel_row1    (sel_row1),
      .sel_row2    (sel_row2),
      .sel_ram     (sel_ram),
      .sel_conflict(sel_conflict),
      .lit_avail   (lit_avail),
      .lit_rd_word (lit_rd_word),
      .lit_win     (lit_win),
      .lit_discard (lit_discard),
      .ldout_valid (ldout_valid),
      .ldout_ready (ldout_ready),
      .ldout_data  (ldout_data),
      .ldout_bytes (ldout_bytes),
      .ldout_last  (ldout_last),
      .ldout_err   (ldout_err),
      .hist_done   (hist_done),
      .hist_free   (hist_free)
  );

endmodule
