module en_get_out_parse (
    input wire clk,
    input wire rst_n,

    // job of the stream
    input  wire        pjob_valid,
    output wire        pjob_ready,
    input  wire [31:0] pjob_len,

    // compressed stream
    input  wire         gstr_valid,
    output reg          gstr_ready,
    input  wire [255:0] gstr_data,
    input  wire [  5:0] gstr_bytes,
    input  wire         gstr_last,
    input  wire         gstr_bad,

    // decompressors
    output wire [  1:0] lblk_valid,
    input  wire [  1:0] lblk_ready,
    output wire [ 33:0] lblk_clen,
    output wire [ 33:0] lblk_ulen,
    output wire [  1:0] ldin_valid,
    input  wire [  1:0] ldin_ready,
    output wire [511:0] ldin_data,
    output wire [ 11:0] ldin_bytes,
    output wire [  1:0] ldin_last,

    // raw payloads
    output wire         raw_valid,
    input  wire         raw_ready,
    output wire [255:0] raw_data,
    output wire [  5:0] raw_bytes,
    output wire         raw_last,

    // blocks in stream order
    output reg         ord_valid,
    input  wire        ord_ready,
    output reg  [ 1:0] ord_src,
    output reg  [16:0] ord_ulen,
    output reg  [31:0] ord_crc,
    output reg         ord_end,
    output reg         ord_bad
);

  // verilator lint_off UNUSEDPARAM
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [1:0] SRC_ENG0 = 2'd0;
  localparam [1:0] SRC_ENG1 = 2'd1;
  localparam [1:0] SRC_RAW = 2'd2;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_HDR = 3'd1;
  localparam [2:0] ST_CHK1 = 3'd2;
  localparam [2:0] ST_CHK2 = 3'd3;
  localparam [2:0] ST_LBLK = 3'd4;
  localparam [2:0] ST_PAY = 3'd5;
  localparam [2:0] ST_DROP = 3'd6;
  localparam [2:0] ST_END = 3'd7;

  localparam [16:0] ULEN_FULL = EN_BLOCK_BYTES[16:0];

  reg  [  2:0] parse_state;
  reg  [  4:0] parse_pos;
  reg  [ 15:0] parse_blk;
  reg  [ 15:0] parse_blk_last;
  reg  [ 16:0] parse_ulen_last;
  reg          parse_seen_last;
  reg          parse_bad;
  reg  [  3:0] parse_got;
  reg  [ 63:0] parse_hdr;
  reg  [ 16:0] parse_rem;
  reg          parse_first;
  reg  [  1:0] parse_route;

  // header checks
  reg          chk_fault_s1;
  reg          chk_final_s1;
  reg  [ 16:0] chk_ulen_s1;
  reg          chk_raw_s1;
  reg  [ 16:0] chk_slen_s1;
  reg  [ 31:0] chk_crc_s1;

  // block hand-off
  reg  [  1:0] lblk_valid_r;
  reg  [ 16:0] lblk_clen_r;
  reg  [ 16:0] lblk_ulen_r;

  // realigner
  wire         align_in_valid;
  wire         align_in_ready;
  wire         align_in_last;
  wire [  5:0] align_in_end;
  wire         align_out_valid;
  wire         align_out_ready;
  wire [255:0] align_out_data;
  wire [  5:0] align_out_bytes;
  wire         align_out_last;
  wire         route_in_ready;
  wire         route_out_valid;
  wire [  1:0] route_out;
  // verilator lint_off UNUSEDSIGNAL
  wire [  2:0] route_count;
  // verilator lint_on UNUSEDSIGNAL

  // a payload cut short by the end of the stream is completed with zero words, so that the
  // engine or the raw path always gets the length it was promised
  wire         pay_pad = parse_state == ST_PAY && parse_seen_last;
  wire         cur_valid = gstr_valid || pay_pad;
  wire [  5:0] cur_bytes = pay_pad ? 6'd32 : gstr_bytes;
  wire [255:0] cur_data = pay_pad ? 256'd0 : gstr_data;

  // word cursor
  wire [  5:0] word_avail = cur_bytes - {1'b0, parse_pos};
  wire [  3:0] hdr_need = 4'd8 - parse_got;
  wire         hdr_fits = {2'b00, hdr_need} <= word_avail;
  wire [  3:0] hdr_take = hdr_fits ? hdr_need : word_avail[3:0];
  wire [  5:0] hdr_pos_next = {1'b0, parse_pos} + {2'b00, hdr_take};
  wire         pay_last = {11'd0, word_avail} >= parse_rem;
  wire [  5:0] pay_pos_next = {1'b0, parse_pos} + parse_rem[5:0];
  wire         pay_take = align_in_valid && align_in_ready;
  wire         pay_pop = pay_take && (!pay_last || pay_pos_next == cur_bytes);
  wire         pay_end_ok = pay_pad || gstr_last && pay_pos_next == gstr_bytes;
  wire         hdr_take_now = parse_state == ST_HDR && gstr_valid && !parse_seen_last;
  wire         gstr_pop = gstr_valid && gstr_ready;

  // header bytes from the cursor
  // verilator lint_off UNUSEDSIGNAL
  wire [255:0] hdr_shifted = gstr_data >> {parse_pos, 3'b000};
  // verilator lint_on UNUSEDSIGNAL
  wire [ 63:0] hdr_keep = ~(64'hFFFF_FFFF_FFFF_FFFF << {parse_got[2:0], 3'b000});
  wire [ 63:0] hdr_next = (parse_hdr & hdr_keep) | (hdr_shifted[63:0] << {parse_got[2:0], 3'b000});

  always @(*) begin
    case (parse_state)
      ST_HDR:  gstr_ready = hdr_take_now && hdr_pos_next == gstr_bytes;
      ST_PAY:  gstr_ready = pay_pop && !pay_pad;
      ST_DROP: gstr_ready = !parse_seen_last;
      default: gstr_ready = 1'b0;
    endcase
  end

  assign pjob_ready = parse_state == ST_IDLE;

  wire chk_fault = chk_fault_s1;
  wire ord_free = !ord_valid || ord_ready;

  // engine choice, the first idle one
  wire engine_pick = !lblk_ready[0] && lblk_ready[1];
  wire [1:0] lblk_fire = lblk_valid_r & lblk_ready;

  // parse state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parse_state     <= ST_IDLE;
      parse_pos       <= 5'd0;
      parse_blk       <= 16'd0;
      parse_seen_last <= 1'b0;
      parse_bad       <= 1'b0;
      parse_got       <= 4'd0;
      parse_rem       <= 17'd0;
      parse_first     <= 1'b0;
      parse_route     <= SRC_RAW;
      lblk_valid_r    <= 2'b00;
      ord_valid       <= 1'b0;
    end else begin
      if (ord_valid && ord_ready) ord_valid <= 1'b0;
      if (gstr_pop && gstr_last) parse_seen_last <= 1'b1;
      if (gstr_pop && gstr_bad) parse_bad <= 1'b1;
      if (pay_pad) parse_bad <= 1'b1;

      case (parse_state)
        ST_IDLE: begin
          if (pjob_valid) begin
            parse_state     <= ST_HDR;
            parse_pos       <= 5'd0;
            parse_blk       <= 16'd0;
            parse_seen_last <= 1'b0;
            parse_bad       <= 1'b0;
            parse_got       <= 4'd0;
          end
        end

        // the object ends at its last word, because decoded blocks make it longer than clen
        ST_HDR: begin
          if (parse_seen_last) begin
            parse_bad   <= 1'b1;
            parse_state <= ST_DROP;
          end else if (gstr_valid) begin
            parse_pos <= gstr_ready ? 5'd0 : hdr_pos_next[4:0];
            if (hdr_fits) begin
              parse_got   <= 4'd0;
              parse_state <= ST_CHK1;
            end else begin
              parse_got <= parse_got + hdr_take;
            end
          end
        end

        ST_CHK1: parse_state <= ST_CHK2;

        ST_CHK2: begin
          if (chk_fault) begin
            parse_bad   <= 1'b1;
            parse_state <= ST_DROP;
          end else if (ord_free) begin
            parse_rem   <= chk_slen_s1;
            parse_first <= 1'b1;
            if (chk_raw_s1) begin
              ord_valid   <= 1'b1;
              parse_route <= SRC_RAW;
              parse_state <= ST_PAY;
            end else begin
              parse_state <= ST_LBLK;
            end
          end
        end

        // valid is raised from a registered ready and held, so the pick never moves
        ST_LBLK: begin
          if (lblk_fire != 2'b00) begin
            lblk_valid_r <= 2'b00;
            ord_valid    <= 1'b1;
            parse_route  <= lblk_fire[1] ? SRC_ENG1 : SRC_ENG0;
            parse_state  <= ST_PAY;
          end else if (lblk_valid_r == 2'b00 && lblk_ready != 2'b00 && !ord_valid) begin
            lblk_valid_r <= engine_pick ? 2'b10 : 2'b01;
          end
        end

        ST_PAY: begin
          if (pay_take) begin
            parse_first <= 1'b0;
            if (pay_last) begin
              parse_pos <= pay_pop || pay_pad ? 5'd0 : pay_pos_next[4:0];
              parse_blk <= parse_blk + 16'd1;
              if (!chk_final_s1) begin
                parse_state <= ST_HDR;
              end else if (pay_end_ok) begin
                parse_state <= ST_END;
              end else begin
                parse_bad   <= 1'b1;
                parse_state <= ST_DROP;
              end
            end else begin
              parse_pos <= 5'd0;
              parse_rem <= parse_rem - {11'd0, word_avail};
            end
          end
        end

        ST_DROP: begin
          parse_pos <= 5'd0;
          if (parse_seen_last || (gstr_pop && gstr_last)) parse_state <= ST_END;
        end

        default: begin
          if (!ord_valid || ord_ready) begin
            ord_valid   <= 1'b1;
            parse_state <= ST_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (parse_state == ST_IDLE) begin
      parse_blk_last  <= pjob_len[31:16] - {15'd0, pjob_len[15:0] == 16'd0};
      parse_ulen_last <= {pjob_len[15:0] == 16'd0, pjob_len[15:0]};
    end
    if (hdr_take_now) parse_hdr <= hdr_next;
  end

  // header checks, two stages. the archive bit lies in the zero field, so a block that en_hfd
  // rejected before decoding is malformed here.
  wire [16:0] hdr_slen = parse_hdr[EN_BHDR_SLEN+:EN_BHDR_SLEN_W];
  wire        hdr_raw = parse_hdr[EN_BHDR_RAW];
  wire        hdr_final = parse_blk == parse_blk_last;
  wire [16:0] hdr_ulen = hdr_final ? parse_ulen_last : ULEN_FULL;

  always @(posedge clk) begin
    if (parse_state == ST_CHK1) begin
      chk_fault_s1 <= parse_hdr[EN_BHDR_RAW-1:EN_BHDR_SLEN_W] != 14'd0 ||
          (hdr_raw ? hdr_slen != hdr_ulen : (hdr_slen == 17'd0 || hdr_slen >= hdr_ulen));
      chk_final_s1 <= hdr_final;
      chk_ulen_s1 <= hdr_ulen;
      chk_raw_s1 <= hdr_raw;
      chk_slen_s1 <= hdr_slen;
      chk_crc_s1 <= parse_hdr[EN_BHDR_CRC+:32];
    end
  end

  wire push_raw = parse_state == ST_CHK2 && !chk_fault && chk_raw_s1 && ord_free;
  wire push_eng = parse_state == ST_LBLK && lblk_fire != 2'b00;
  wire push_end = parse_state == ST_END && ord_free;

  always @(posedge clk) begin
    if (push_raw || push_eng) begin
      ord_src  <= push_raw ? SRC_RAW : (lblk_fire[1] ? SRC_ENG1 : SRC_ENG0);
      ord_ulen <= chk_ulen_s1;
      ord_crc  <= chk_crc_s1;
      ord_end  <= 1'b0;
      ord_bad  <= 1'b0;
    end else if (push_end) begin
      ord_src <= SRC_RAW;
      ord_end <= 1'b1;
      ord_bad <= parse_bad;
    end
  end

  // block descriptors
  always @(posedge clk) begin
    if (parse_state == ST_CHK2) begin
      lblk_clen_r <= chk_slen_s1;
      lblk_ulen_r <= chk_ulen_s1;
    end
  end

  assign lblk_valid = lblk_valid_r;
  assign lblk_clen = {lblk_clen_r, lblk_clen_r};
  assign lblk_ulen = {lblk_ulen_r, lblk_ulen_r};

  // payload realignment
  assign align_in_valid = parse_state == ST_PAY && cur_valid && (!parse_first || route_in_ready);
  assign align_in_last = pay_last;
  assign align_in_end = pay_pos_next;

  en_realign #(
      .BEAT_BYTES(32)
  ) u_align (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (align_in_valid),
      .in_ready (align_in_ready),
      .in_data  (cur_data),
      .in_offset(parse_pos),
      .in_last  (align_in_last),
      .in_end   (align_in_end),
      .out_valid(align_out_valid),
      .out_ready(align_out_ready),
      .out_data (align_out_data),
      .out_bytes(align_out_bytes),
      .out_last (align_out_last)
  );

  en_fifo #(
      .WIDTH(2),
      .DEPTH(4)
  ) u_route (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pay_take && parse_first),
      .in_ready (route_in_ready),
      .in_data  (parse_route),
      .out_valid(route_out_valid),
      .out_ready(align_out_valid && align_out_ready && align_out_last),
      .out_data (route_out),
      .count    (route_count)
  );

  // a block's payload is buffered ahead of its engine, so the parser can reach the next header
  wire [1:0] buf_in_ready;
  wire [1:0] buf_in_valid = {
    align_out_valid && route_out_valid && route_out == SRC_ENG1,
    align_out_valid && route_out_valid && route_out == SRC_ENG0
  };

  genvar engine;
  generate
    for (engine = 0; engine < 2; engine = engine + 1) begin : g_buf
      en_get_out_buf u_buf (
          .clk       (clk),
          .rst_n     (rst_n),
          .start     (lblk_fire[engine]),
          .start_clen(lblk_clen_r),
          .in_valid  (buf_in_valid[engine]),
          .in_ready  (buf_in_ready[engine]),
          .in_data   (align_out_data),
          .out_valid (ldin_valid[engine]),
          .out_ready (ldin_ready[engine]),
          .out_data  (ldin_data[engine*256+:256]),
          .out_bytes (ldin_bytes[engine*6+:6]),
          .out_last  (ldin_last[engine])
      );
    end
  endgenerate

  assign align_out_ready = route_out_valid && (route_out == SRC_ENG0 ? buf_in_ready[0] :
      (route_out == SRC_ENG1 ? buf_in_ready[1] : raw_ready));

  assign raw_valid = align_out_valid && route_out_valid && route_out == SRC_RAW;
  assign raw_data = align_out_data;
  assign raw_bytes = align_out_bytes;
  assign raw_last = align_out_last;

endmodule
