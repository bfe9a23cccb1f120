module en_lzd_parse (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire [16:0] clen,
    input  wire [16:0] ulen,
    input  wire [11:0] in_words,
    output wire [16:0] parse_pos,
    input  wire [23:0] parse_bytes,
    output wire        seg_valid,
    input  wire        seg_ready,
    output wire [37:0] seg_data,
    output wire        run_valid,
    input  wire        run_ready,
    output wire [34:0] run_data,
    output wire        parse_done
);

  // verilator lint_off UNUSEDPARAM
  // the shared constants file defines far more names than one unit uses
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [2:0] ST_TOKEN = 3'd0;
  localparam [2:0] ST_LLEXT = 3'd1;
  localparam [2:0] ST_OFFSET = 3'd2;
  localparam [2:0] ST_MLEXT = 3'd3;
  localparam [2:0] ST_END = 3'd4;
  localparam [2:0] ST_DONE = 3'd5;

  localparam [1:0] SEG_LIT = 2'd0;
  localparam [1:0] SEG_MATCH = 2'd1;
  localparam [1:0] SEG_END = 2'd2;

  localparam [16:0] LEN_MAX = 17'h1ffff;
  localparam [7:0] BYTE_RUN = 8'hff;
  localparam [3:0] NIBBLE_EXT = 4'hf;

  reg  [ 2:0] pr_state;
  reg  [16:0] pr_pos;
  reg  [ 3:0] pr_nm;
  reg  [16:0] pr_acc;
  reg  [15:0] pr_off;
  reg  [16:0] pr_out;
  reg  [16:0] pr_room;
  reg  [ 2:0] pr_err;

  wire [ 7:0] pr_b0 = parse_bytes[7:0];
  wire [ 7:0] pr_b1 = parse_bytes[15:8];
  wire [ 7:0] pr_b2 = parse_bytes[23:16];

  wire [16:0] pr_pos1 = pr_pos + 17'd1;
  wire [16:0] pr_pos2 = pr_pos + 17'd2;
  wire [16:0] pr_pos3 = pr_pos + 17'd3;

  wire        pr_at_end = (pr_pos >= clen);
  wire        pr_avail0 = (pr_pos[16:5] < in_words);
  wire        pr_avail1 = (pr_pos1[16:5] < in_words);
  wire        pr_avail2 = (pr_pos2[16:5] < in_words);

  // token fields
  wire        pr_nl15 = (pr_b0[7:4] == NIBBLE_EXT);
  wire        pr_ext_cut = pr_nl15 && (pr_pos1 >= clen);
  wire        pr_tok_ready = pr_avail0 && (!pr_nl15 || pr_ext_cut || pr_avail1);
  wire        pr_nm15 = (pr_nm == NIBBLE_EXT);

  // saturating length sums
  wire [17:0] pr_acc_run = {1'b0, pr_acc} + 18'd255;
  wire [17:0] pr_acc_end = {1'b0, pr_acc} + {10'd0, pr_b0};
  wire [16:0] pr_acc_next = pr_acc_run[17] ? LEN_MAX : pr_acc_run[16:0];
  wire [16:0] pr_acc_last = pr_acc_end[17] ? LEN_MAX : pr_acc_end[16:0];

  // literal run once its length is known
  reg         pr_lit_known;
  reg  [16:0] pr_ll;
  reg  [16:0] pr_lpos;

  always @(*) begin
    pr_lit_known = 1'b0;
    pr_ll        = {13'd0, pr_b0[7:4]};
    pr_lpos      = pr_pos1;
    if (pr_state == ST_TOKEN) begin
      pr_lit_known = !pr_at_end && pr_tok_ready && !pr_ext_cut && !(pr_nl15 && pr_b1 == BYTE_RUN);
      if (pr_nl15) begin
        pr_ll   = 17'd15 + {9'd0, pr_b1};
        pr_lpos = pr_pos2;
      end
    end else if (pr_state == ST_LLEXT) begin
      pr_lit_known = !pr_at_end && pr_avail0 && (pr_b0 != BYTE_RUN);
      pr_ll        = pr_acc_last;
    end
  end

  wire [17:0] pr_q_full = {1'b0, pr_lpos} + {1'b0, pr_ll};
  wire [16:0] pr_q = pr_q_full[16:0];
  wire        pr_lit_long = (pr_ll > pr_room);
  wire        pr_lit_cut = (pr_q_full > {1'b0, clen});
  wire        pr_lit_zero = (pr_ll == 17'd0);
  wire        pr_lit_ok = pr_lit_known && !pr_lit_long && !pr_lit_cut;
  wire        pr_lit_final = (pr_q == clen);
  wire [16:0] pr_room_lit = pr_room - pr_ll;

  // match once its length is known
  wire        pr_off_cut = ({1'b0, pr_pos2} + {17'd0, pr_nm15}) > {1'b0, clen};
  wire        pr_off_ready = pr_nm15 ? pr_avail2 : pr_avail1;
  reg         pr_match_known;
  reg  [16:0] pr_ml;
  reg  [15:0] pr_moff;
  reg  [16:0] pr_mnext;

  always @(*) begin
    pr_match_known = 1'b0;
    pr_ml          = {13'd0, pr_nm} + 17'd4;
    pr_moff        = {pr_b1, pr_b0};
    pr_mnext       = pr_pos2;
    if (pr_state == ST_OFFSET) begin
      pr_match_known = !pr_off_cut && pr_off_ready && !(pr_nm15 && pr_b2 == BYTE_RUN);
      if (pr_nm15) begin
        pr_ml    = 17'd19 + {9'd0, pr_b2};
        pr_mnext = pr_pos3;
      end
    end else if (pr_state == ST_MLEXT) begin
      pr_match_known = !pr_at_end && pr_avail0 && (pr_b0 != BYTE_RUN);
      pr_ml          = pr_acc_last;
      pr_moff        = pr_off;
      pr_mnext       = pr_pos1;
    end
  end

  wire pr_off_zero = (pr_moff == 16'd0);
  wire pr_off_far = ({1'b0, pr_moff} > pr_out);
  wire pr_match_long = (pr_ml > pr_room);
  wire pr_match_ok = pr_match_known && !pr_off_zero && !pr_off_far && !pr_match_long;

  // pushes
  wire pr_push_lit = pr_lit_ok && !pr_lit_zero;
  wire pr_push_end = (pr_state == ST_END);
  wire pr_lit_go = pr_lit_ok && (pr_lit_zero || (seg_ready && run_ready));
  wire pr_match_go = pr_match_ok && seg_ready;
  wire pr_end_go = pr_push_end && seg_ready && run_ready;

  assign seg_valid = (pr_push_lit && run_ready) || pr_match_ok || (pr_push_end && run_ready);
  assign seg_data = pr_push_end ? {pr_err, 16'd0, 17'd0, SEG_END} :
                    pr_match_ok ? {3'd0, pr_moff, pr_ml, SEG_MATCH} :
                    {3'd0, 16'd0, pr_ll, SEG_LIT};
  assign run_valid = (pr_push_lit || pr_push_end) && seg_ready;
  assign run_data = pr_push_end ? {1'b1, 17'd0, 17'd0} : {1'b0, pr_ll, pr_lpos};
  assign parse_pos = pr_pos;
  assign parse_done = (pr_state == ST_DONE);

  // state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pr_state <= ST_DONE;
      pr_pos   <= 17'd0;
      pr_nm    <= 4'd0;
      pr_acc   <= 17'd0;
      pr_off   <= 16'd0;
      pr_out   <= 17'd0;
      pr_room  <= 17'd0;
      pr_err   <= EN_LZD_OK;
    end else if (start) begin
      pr_state <= ST_TOKEN;
      pr_pos   <= 17'd0;
      pr_out   <= 17'd0;
      pr_room  <= ulen;
      pr_err   <= EN_LZD_OK;
    end else begin
      case (pr_state)
        ST_TOKEN, ST_LLEXT: begin
          if (pr_at_end || (pr_state == ST_TOKEN && pr_tok_ready && pr_ext_cut)) begin
            pr_err   <= EN_LZD_INPUT_SHORT;
            pr_state <= ST_END;
          end else if (pr_state == ST_TOKEN && pr_tok_ready && pr_nl15 && pr_b1 == BYTE_RUN) begin
            pr_acc   <= 17'd270;
            pr_nm    <= pr_b0[3:0];
            pr_pos   <= pr_pos2;
            pr_state <= ST_LLEXT;
          end else if (pr_state == ST_LLEXT && pr_avail0 && pr_b0 == BYTE_RUN) begin
            pr_acc <= pr_acc_next;
            pr_pos <= pr_pos1;
          end else if (pr_lit_known && pr_lit_long) begin
            pr_err   <= EN_LZD_OUTPUT_LONG;
            pr_state <= ST_END;
          end else if (pr_lit_known && pr_lit_cut) begin
            pr_err   <= EN_LZD_INPUT_SHORT;
            pr_state <= ST_END;
          end else if (pr_lit_go) begin
            if (pr_state == ST_TOKEN) begin
              pr_nm <= pr_b0[3:0];
            end
            pr_out  <= pr_out + pr_ll;
            pr_room <= pr_room_lit;
            pr_pos  <= pr_q;
            if (pr_lit_final) begin
              pr_err   <= (pr_room_lit == 17'd0) ? EN_LZD_OK : EN_LZD_OUTPUT_SHORT;
              pr_state <= ST_END;
            end else begin
              pr_state <= ST_OFFSET;
            end
          end
        end
        ST_OFFSET, ST_MLEXT: begin
          if ((pr_state == ST_OFFSET && pr_off_cut) || (pr_state == ST_MLEXT && pr_at_end)) begin
            pr_err   <= EN_LZD_INPUT_SHORT;
            pr_state <= ST_END;
          end else if (pr_state == ST_OFFSET && pr_off_ready && pr_nm15 && pr_b2 == BYTE_RUN) begin
            pr_acc   <= 17'd274;
            pr_off   <= {pr_b1, pr_b0};
            pr_pos   <= pr_pos3;
            pr_state <= ST_MLEXT;
          end else if (pr_state == ST_MLEXT && pr_avail0 && pr_b0 == BYTE_RUN) begin
            pr_acc <= pr_acc_next;
            pr_pos <= pr_pos1;
          end else if (pr_match_known && pr_off_zero) begin
            pr_err   <= EN_LZD_OFFSET_ZERO;
            pr_state <= ST_END;
          end else if (pr_match_known && pr_off_far) begin
            pr_err   <= EN_LZD_OFFSET_FAR;
            pr_state <= ST_END;
          end else if (pr_match_known && pr_match_long) begin
            pr_err   <= EN_LZD_OUTPUT_LONG;
            pr_state <= ST_END;
          end else if (pr_match_go) begin
            pr_out   <= pr_out + pr_ml;
            pr_room  <= pr_room - pr_ml;
            pr_pos   <= pr_mnext;
            pr_state <= ST_TOKEN;
          end
        end
        ST_END: begin
          if (pr_end_go) begin
            pr_state <= ST_DONE;
          end
        end
        default: begin
          pr_state <= ST_DONE;
        end
      endcase
    end
  end

endmodule
