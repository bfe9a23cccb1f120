// covers: REQ-ARC-060 REQ-ARC-061 REQ-ARC-062 REQ-HFD-002 REQ-HFD-003 REQ-HFD-004 REQ-HFD-005 REQ-HFD-010
module en_hfd_formal #(
    // the objects of one case, two of at most two blocks each, bit o or block b = 2o + q
    parameter logic [ 1:0] DEC    = 2'b11,
    parameter logic [ 1:0] TWO    = 2'b11,
    parameter logic [ 1:0] CUT    = 2'b00,
    parameter logic [ 7:0] KIND   = 8'h00,
    parameter logic [ 7:0] BAD    = 8'h00,
    parameter logic [23:0] SLEN   = {4{6'd2}},
    parameter logic [31:0] CTRL   = 32'h0,
    parameter logic [11:0] REST   = 12'd0,
    parameter logic [13:0] CUTPOS = 14'd0,
    // longest wait for a word taken or emitted
    parameter integer      STALL_MAX = 16
) (
    input logic       clk,
    input logic       watch_obj_sel,
    input logic [7:0] watch_sel,
    input logic       in_go,
    input logic       out_ready
);

  localparam integer OBJS = 2;
  localparam integer BLOCKS = 2 * OBJS;
  localparam integer SLEN_MAX = 40;
  localparam integer POS_W = 8;
  localparam [1:0] KIND_LZ4 = 2'd0;
  localparam [1:0] KIND_RAW = 2'd1;
  localparam [1:0] KIND_ARC = 2'd2;
  localparam [1:0] KIND_BAD = 2'd3;
  localparam [7:0] JUNK = 8'hEE;

  logic rst_n = 1'b0;
  logic started = 1'b0;

  always @(posedge clk) begin
    rst_n   <= 1'b1;
    started <= rst_n;
  end

  wire [ 1:0] obj_dec = DEC;
  wire [ 1:0] obj_two = TWO;
  wire [ 1:0] obj_cut = CUT;
  wire [ 7:0] blk_kind = KIND;
  wire [ 7:0] blk_bad = BAD;
  wire [23:0] blk_slen = SLEN;
  wire [31:0] blk_ctrl = CTRL;
  wire [11:0] obj_rest = REST;
  wire [13:0] obj_cutpos = CUTPOS;

  // the watched output byte, chosen freely in the reset cycle
  logic       watch_obj;
  logic [7:0] watch_pos;

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_obj <= watch_obj_sel;
      watch_pos <= watch_sel;
    end
  end

  // block headers, spans in the input and in the output, and the mark of each block
  logic [BLOCKS-1:0][63:0] hdr;
  logic [BLOCKS-1:0][63:0] new_hdr;
  logic [BLOCKS-1:0][POS_W-1:0] pay;
  logic [BLOCKS-1:0][POS_W-1:0] in_start;
  logic [BLOCKS-1:0][POS_W-1:0] in_full_end;
  logic [BLOCKS-1:0][POS_W-1:0] in_end;
  logic [BLOCKS-1:0] present;
  logic [BLOCKS-1:0] decoded;
  logic [BLOCKS-1:0] zeros;
  logic [BLOCKS-1:0] bad;
  logic [BLOCKS-1:0][3:0] rej;
  logic [BLOCKS-1:0][POS_W-1:0] out_len;
  logic [BLOCKS-1:0][POS_W-1:0] out_start;
  logic [BLOCKS-1:0][POS_W-1:0] out_end;
  logic [OBJS-1:0][POS_W-1:0] obj_full;
  logic [OBJS-1:0][POS_W-1:0] obj_len;
  logic [OBJS-1:0][POS_W-1:0] obj_out;
  logic [BLOCKS-1:0][7:0] blk_n;

  always @(*) begin
    for (int b = 0; b < BLOCKS; b++) begin
      logic [ 1:0] kind;
      logic [16:0] field;
      logic        arc;
      logic        raw;
      logic [ 7:0] ctrl;
      kind  = blk_kind[2*b+:2];
      ctrl  = blk_ctrl[8*b+:8];
      blk_n[b] = {3'd0, ctrl[7:4], 1'b1};
      field = {11'd0, blk_slen[6*b+:6]};
      arc   = kind == KIND_ARC;
      raw   = kind == KIND_RAW;
      if (kind == KIND_BAD) begin
        case (blk_bad[2*b+:2])
          2'd0: field = 17'd0;
          2'd1: begin
            arc = 1'b1;
            raw = 1'b1;
          end
          default: field = 17'h10000 + field;
        endcase
      end
      hdr[b]     = {30'd0, 2'(b), raw, arc, 13'd0, field};
      new_hdr[b] = {30'd0, 2'(b), ctrl[3], 1'b0, 13'd0, 9'd0, blk_n[b]};
      pay[b]     = (kind == KIND_BAD) ? POS_W'(obj_rest[6*(b/2)+:6]) : POS_W'(blk_slen[6*b+:6]);
    end
    for (int o = 0; o < OBJS; o++) begin
      in_start[2*o]      = '0;
      in_full_end[2*o]   = POS_W'(8) + pay[2*o];
      in_start[2*o+1]    = in_full_end[2*o];
      in_full_end[2*o+1] = in_full_end[2*o] + POS_W'(8) + pay[2*o+1];
      present[2*o]       = 1'b1;
      present[2*o+1]     = obj_two[o] && blk_kind[4*o+:2] != KIND_BAD;
      obj_full[o]        = present[2*o+1] ? in_full_end[2*o+1] : in_full_end[2*o];
      obj_len[o]         = obj_cut[o] ? obj_cutpos[7*o+:7] : obj_full[o];
      present[2*o+1]     = present[2*o+1] && in_start[2*o+1] < obj_len[o];
      for (int q = 0; q < 2; q++) begin
        int b;
        logic [7:0] ctrl;
        logic stored;
        logic arc_block;
        b = 2 * o + q;
        ctrl = blk_ctrl[8*b+:8];
        in_end[b] = (in_full_end[b] < obj_len[o]) ? in_full_end[b] : obj_len[o];
        arc_block = obj_dec[o] && present[b] && blk_kind[2*b+:2] == KIND_ARC &&
                    in_full_end[b] <= obj_len[o];
        stored = blk_slen[6*b+:6] < 6'd2;
        decoded[b] = arc_block && !stored && ctrl[1:0] != 2'd1;
        zeros[b] = decoded[b] && ctrl[1:0] == 2'd2;
        bad[b] = arc_block && (stored || ctrl[1:0] != 2'd0);
        rej[b] = !bad[b] ? 4'd0 : stored ? 4'd6 : (ctrl[1:0] == 2'd1) ? (ctrl[2] ? 4'd6 : 4'd1) :
                 (ctrl[1:0] == 2'd2) ? 4'd7 : (ctrl[2] ? 4'd10 : 4'd9);
        out_len[b] = decoded[b] ? POS_W'(8) + blk_n[b] : in_end[b] - in_start[b];
      end
      out_start[2*o]   = '0;
      out_start[2*o+1] = out_len[2*o];
      out_end[2*o]     = out_len[2*o];
      out_end[2*o+1]   = present[2*o+1] ? out_len[2*o] + out_len[2*o+1] : out_len[2*o];
      obj_out[o]       = out_end[2*o+1];
    end
  end

  // the case itself must be well formed
  always @(*) begin
    if (started) begin
      for (int b = 0; b < BLOCKS; b++) begin
        assert (blk_slen[6*b+:6] >= 6'd1 && blk_slen[6*b+:6] <= SLEN_MAX);
      end
      for (int o = 0; o < OBJS; o++) begin
        assert (obj_rest[6*o+:6] <= SLEN_MAX);
        assert (!obj_cut[o] || (obj_cutpos[7*o+:7] >= 7'd1 && obj_cutpos[7*o+:7] < obj_full[o]));
      end
      assume (watch_pos < obj_out[watch_obj]);
    end
  end

  // source bytes: headers, payloads all of the block's tag, which also steers the checks, and
  // the rest after a bad header numbered by block and offset
  function automatic logic [7:0] in_byte(input int o, input logic [POS_W-1:0] pos);
    int b;
    logic [POS_W-1:0] off;
    b   = (pos < in_full_end[2*o]) ? 2 * o : 2 * o + 1;
    off = pos - in_start[b];
    if (off < POS_W'(8)) begin
      in_byte = hdr[b][8*off[2:0]+:8];
    end else if (blk_kind[2*b+:2] != KIND_BAD) begin
      in_byte = blk_ctrl[8*b+:8];
    end else begin
      in_byte = {2'(b), 6'(off - POS_W'(8))};
    end
  endfunction

  function automatic logic [7:0] out_byte(input int o, input logic [POS_W-1:0] pos);
    int b;
    logic [POS_W-1:0] off;
    logic [POS_W-1:0] body;
    b    = (pos < out_len[2*o]) ? 2 * o : 2 * o + 1;
    off  = pos - out_start[b];
    body = off - POS_W'(8);
    if (!decoded[b]) begin
      out_byte = in_byte(o, in_start[b] + off);
    end else if (off < POS_W'(8)) begin
      out_byte = new_hdr[b][8*off[2:0]+:8];
    end else if (zeros[b]) begin
      out_byte = 8'd0;
    end else begin
      out_byte = {blk_ctrl[8*b+4+:4], body[3:0]};
    end
  endfunction

  // the objects in order, in full words but the last, each held until taken
  logic [1:0] in_obj = 2'd0;
  logic [POS_W-1:0] in_pos = '0;
  logic in_valid = 1'b0;
  logic in_ready;
  logic [5:0] in_bytes;
  logic [255:0] in_data;
  wire [0:0] in_idx = in_obj[0];
  wire [POS_W-1:0] in_left = obj_len[in_idx] - in_pos;
  wire in_last = POS_W'(in_bytes) == in_left;

  always @(*) begin
    for (int i = 0; i < 32; i++) begin
      in_data[8*i+:8] = (6'(i) < in_bytes) ? in_byte(in_idx, in_pos + POS_W'(i)) : JUNK;
    end
  end

  always @(posedge clk) begin
    if (in_valid && in_ready) begin
      in_valid <= 1'b0;
      if (in_last) begin
        in_obj <= in_obj + 2'd1;
        in_pos <= '0;
      end else begin
        in_pos <= in_pos + POS_W'(in_bytes);
      end
    end else if (started && !in_valid && in_go && in_obj < 2'd2) begin
      in_valid <= 1'b1;
      in_bytes <= (in_left > POS_W'(32)) ? 6'd32 : 6'(in_left);
    end
  end

  logic         out_valid;
  logic [255:0] out_data;
  logic [  5:0] out_bytes;
  logic         out_last;
  logic [  7:0] out_user;
  logic         out_bad;
  logic [  3:0] out_rej;
  logic [  2:0] busy;

  en_hfd #(
      .USER_W(8)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .in_bytes (in_bytes),
      .in_last  (in_last),
      .in_decode(obj_dec[in_idx]),
      .in_user  ({7'h50, in_idx}),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .out_bytes(out_bytes),
      .out_last (out_last),
      .out_user (out_user),
      .out_bad  (out_bad),
      .out_rej  (out_rej),
      .busy     (busy)
  );

  // output side: the object in order, its place in it, the block a word ends, the watched byte
  logic [1:0] out_obj = 2'd0;
  logic [POS_W-1:0] out_pos = '0;

  wire out_fire = out_valid && out_ready;
  wire [0:0] out_idx = out_obj[0];
  wire [POS_W-1:0] word_end = out_pos + POS_W'(out_bytes);
  wire [POS_W-1:0] watch_lane = watch_pos - out_pos;
  wire watch_in_word = out_obj < 2'd2 && out_idx == watch_obj && watch_pos >= out_pos &&
                       watch_pos < word_end;

  logic end_bad;
  logic [3:0] end_rej;
  logic end_alone;

  always @(*) begin
    end_bad   = 1'b0;
    end_rej   = 4'd0;
    end_alone = 1'b1;
    for (int q = 0; q < 2; q++) begin
      int b;
      b = 2 * out_idx + q;
      if ((q == 0 || present[b]) && word_end == out_end[b] && bad[b]) begin
        end_bad   = 1'b1;
        end_rej   = rej[b];
        end_alone = out_pos >= out_start[b];
      end
    end
  end

  always @(posedge clk) begin
    if (out_fire) begin
      out_pos <= out_last ? '0 : word_end;
      if (out_last) out_obj <= out_obj + 2'd1;
    end
  end

  // every byte of every block leaves once and in order, objects end where their input ends, a
  // bad block is marked on its last word and shares no word
  always @(posedge clk) begin
    if (started && out_fire) begin
      a_obj_order : assert (out_obj < 2'd2 && out_user == {7'h50, out_idx});
      a_obj_bytes : assert (out_bytes >= 6'd1 && out_bytes <= 6'd32);
      a_obj_end : assert (word_end <= obj_out[out_idx] && out_last == (word_end == obj_out[out_idx]));
      a_obj_stream : assert (!watch_in_word || out_data[8*watch_lane[4:0]+:8] == out_byte(watch_obj, watch_pos));
      a_bad : assert (out_bad == end_bad && out_rej == end_rej && end_alone);
    end
  end

  // last word of the case
  wire case_end_now = started && out_fire && out_last && out_obj == 2'd1;

  always @(posedge clk) begin
    c_case_end : cover (case_end_now);
  end

  // bounded liveness: while the output stays ready and the oldest object still to leave is taken
  // whole or offered, a word is taken or leaves at least every STALL_MAX cycles
  logic [5:0] stall = 6'd0;

  wire owed = out_obj < 2'd2 && (in_obj > out_obj || in_valid);

  always @(posedge clk) begin
    if (!started || out_fire || in_valid && in_ready || !out_ready || !owed) begin
      stall <= 6'd0;
    end else begin
      stall <= stall + 6'd1;
    end
    if (started) begin
      a_no_stall : assert (stall < STALL_MAX);
    end
  end

endmodule
