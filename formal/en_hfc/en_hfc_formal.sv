// covers: REQ-ARC-060 REQ-ARC-061 REQ-ARC-062 REQ-HFC-002 REQ-HFC-005 REQ-HFC-007
module en_hfc_formal #(
    // the objects of one case, two of at most two blocks each, bit o or block b = 2o + q
    parameter logic [ 1:0] MIG    = 2'b00,
    parameter logic [ 1:0] FMT    = 2'b11,
    parameter logic [ 1:0] SILENT = 2'b00,
    parameter logic [ 1:0] TWO    = 2'b11,
    parameter logic [ 1:0] CUT    = 2'b00,
    parameter logic [ 7:0] KIND   = 8'h00,
    parameter logic [ 7:0] BAD    = 8'h00,
    parameter logic [23:0] SLEN   = {4{6'd1}},
    parameter logic [31:0] CTRL   = 32'h0,
    parameter logic [11:0] REST   = 12'd0,
    parameter logic [13:0] CUTPOS = 14'd0,
    // longest wait for a word taken or emitted
    parameter integer      STALL_MAX = 40
) (
    input logic       clk,
    input logic       watch_obj_sel,
    input logic [9:0] watch_sel,
    input logic       pin_go,
    input logic       obj_go,
    input logic       mobj_go,
    input logic [5:0] obj_pick,
    input logic [5:0] mobj_pick,
    input logic       pout_ready,
    input logic       sobj_ready,
    input logic       smobj_ready
);

  localparam integer OBJS = 2;
  localparam integer BLOCKS = 2 * OBJS;
  localparam integer SLEN_MAX = 40;
  localparam integer POS_W = 10;
  localparam integer IN_W = 7;
  localparam integer HEAD_BYTES = 304;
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

  wire [ 1:0] obj_mig = MIG;
  wire [ 1:0] obj_fmt = FMT;
  wire [ 1:0] obj_silent = SILENT & MIG;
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
  logic [9:0] watch_pos;

  always @(posedge clk) begin
    if (!rst_n) begin
      watch_obj <= watch_obj_sel;
      watch_pos <= watch_sel;
    end
  end

  // block headers, spans in the input and in the output
  logic [BLOCKS-1:0][63:0] hdr;
  logic [BLOCKS-1:0][IN_W-1:0] pay;
  logic [BLOCKS-1:0][IN_W-1:0] in_start;
  logic [BLOCKS-1:0][IN_W-1:0] in_full_end;
  logic [BLOCKS-1:0][IN_W-1:0] in_end;
  logic [BLOCKS-1:0] present;
  logic [BLOCKS-1:0] kept;
  logic [BLOCKS-1:0][POS_W-1:0] out_len;
  logic [BLOCKS-1:0][POS_W-1:0] out_start;
  logic [OBJS-1:0][IN_W-1:0] obj_full;
  logic [OBJS-1:0][IN_W-1:0] obj_len;
  logic [OBJS-1:0][POS_W-1:0] obj_out;

  always @(*) begin
    for (int b = 0; b < BLOCKS; b++) begin
      logic [ 1:0] kind;
      logic [16:0] field;
      logic        arc;
      logic        raw;
      kind  = blk_kind[2*b+:2];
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
      hdr[b] = {30'd0, 2'(b), raw, arc, 13'd0, field};
      pay[b] = (kind == KIND_BAD) ? IN_W'(obj_rest[6*(b/2)+:6]) : IN_W'(blk_slen[6*b+:6]);
    end
    for (int o = 0; o < OBJS; o++) begin
      in_start[2*o]        = '0;
      in_full_end[2*o]     = IN_W'(8) + pay[2*o];
      in_start[2*o+1]      = in_full_end[2*o];
      in_full_end[2*o+1]   = in_full_end[2*o] + IN_W'(8) + pay[2*o+1];
      present[2*o]         = 1'b1;
      present[2*o+1]       = obj_two[o] && blk_kind[4*o+:2] != KIND_BAD;
      obj_full[o]          = present[2*o+1] ? in_full_end[2*o+1] : in_full_end[2*o];
      obj_len[o]           = obj_cut[o] ? obj_cutpos[7*o+:7] : obj_full[o];
      present[2*o+1]       = present[2*o+1] && in_start[2*o+1] < obj_len[o];
      for (int q = 0; q < 2; q++) begin
        int b;
        logic [1:0] kind;
        logic [7:0] ctrl;
        b = 2 * o + q;
        kind = blk_kind[2*b+:2];
        ctrl = blk_ctrl[8*b+:8];
        in_end[b] = (in_full_end[b] < obj_len[o]) ? in_full_end[b] : obj_len[o];
        kept[b] = obj_fmt[o] && present[b] && in_full_end[b] <= obj_len[o] &&
                  (kind == KIND_RAW || (kind == KIND_LZ4 && ctrl[0])) && ctrl[1];
        out_len[b] = kept[b] ? POS_W'(HEAD_BYTES) + POS_W'(ctrl[4:2]) + POS_W'(ctrl[7:5]) :
                               POS_W'(in_end[b] - in_start[b]);
      end
      out_start[2*o]   = '0;
      out_start[2*o+1] = out_len[2*o];
      obj_out[o]       = present[2*o+1] ? out_len[2*o] + out_len[2*o+1] : out_len[2*o];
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

  // source bytes: headers, payloads all of the block's tag, which also steers the code side,
  // and the rest after a bad header numbered by block and offset
  function automatic logic [7:0] in_byte(input int o, input logic [IN_W-1:0] pos);
    int b;
    logic [IN_W-1:0] off;
    b   = (pos < in_full_end[2*o]) ? 2 * o : 2 * o + 1;
    off = pos - in_start[b];
    if (off < IN_W'(8)) begin
      in_byte = hdr[b][8*off[2:0]+:8];
    end else if (blk_kind[2*b+:2] != KIND_BAD) begin
      in_byte = blk_ctrl[8*b+:8];
    end else begin
      in_byte = {2'(b), 6'(off - IN_W'(8))};
    end
  endfunction

  function automatic logic [7:0] out_byte(input int o, input logic [POS_W-1:0] pos);
    int b;
    logic [POS_W-1:0] off;
    logic [3:0] word;
    logic [2:0] first;
    b     = (pos < out_len[2*o]) ? 2 * o : 2 * o + 1;
    off   = pos - out_start[b];
    first = blk_ctrl[8*b+2+:3];
    word  = (off < POS_W'(HEAD_BYTES)) ? 4'(off >> 5) :
            ((off < POS_W'(HEAD_BYTES) + POS_W'(first)) ? 4'd10 : 4'd10 + 4'(first != 3'd0));
    if (kept[b]) begin
      out_byte = {2'(b), 2'b10, word};
    end else begin
      out_byte = in_byte(o, in_start[b] + IN_W'(off));
    end
  endfunction

  // plans in order, job equal to the object number
  logic [1:0] plans_in = 2'd0;
  logic [1:0] plans_out = 2'd0;
  logic       pin_valid;
  logic       pin_ready;
  logic       pin_hold = 1'b0;
  wire  [0:0] pin_idx = plans_in[0];

  assign pin_valid = started && plans_in < OBJS && (pin_go || pin_hold);

  always @(posedge clk) begin
    pin_hold <= pin_valid && !pin_ready;
    if (pin_valid && pin_ready) plans_in <= plans_in + 2'd1;
  end

  // each source sends its own objects in plan order, each word held until taken: full words but
  // the last for a format bit of 1, else 1 to 32 bytes
  logic [1:0] src_obj[2];
  logic [IN_W-1:0] src_pos[2];
  logic src_valid[2];
  logic [5:0] src_bytes[2];
  logic src_ready[2];
  logic [1:0] src_next[2];
  logic [255:0] src_data[2];
  logic [OBJS-1:0] in_done = '0;

  initial begin
    src_obj[0] = 2'd0;
    src_obj[1] = 2'd0;
    src_pos[0] = '0;
    src_pos[1] = '0;
    src_valid[0] = 1'b0;
    src_valid[1] = 1'b0;
  end

  always @(*) begin
    for (int s = 0; s < 2; s++) begin
      src_next[s] = 2'd2;
      for (int o = OBJS - 1; o >= 0; o--) begin
        if (o >= src_obj[s] && obj_mig[o] == s[0]) src_next[s] = 2'(o);
      end
      for (int i = 0; i < 32; i++) begin
        src_data[s][8*i+:8] = (6'(i) < src_bytes[s] && src_next[s] < 2'd2) ?
            in_byte(src_next[s][0], src_pos[s] + IN_W'(i)) : JUNK;
      end
    end
  end

  always @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      logic go;
      logic [5:0] pick;
      logic [IN_W-1:0] left;
      go   = (s == 0) ? obj_go : mobj_go;
      pick = (s == 0) ? obj_pick : mobj_pick;
      if (obj_fmt[src_next[s][0]]) pick = 6'd32;
      left = obj_len[src_next[s][0]] - src_pos[s];
      if (src_valid[s] && src_ready[s]) begin
        src_valid[s] <= 1'b0;
        if (IN_W'(src_bytes[s]) == left) begin
          src_obj[s] <= src_next[s] + 2'd1;
          src_pos[s] <= '0;
          in_done[src_next[s][0]] <= 1'b1;
        end else begin
          src_pos[s] <= src_pos[s] + IN_W'(src_bytes[s]);
        end
      end else if (started && !src_valid[s] && go && src_next[s] < 2'd2 && !obj_silent[src_next[s][0]]) begin
        src_valid[s] <= 1'b1;
        src_bytes[s] <= (IN_W'(pick) < left) ? pick : 6'(left);
      end
    end
  end

  always @(*) begin
    if (started) begin
      assume (obj_pick >= 6'd1 && obj_pick <= 6'd32);
      assume (mobj_pick >= 6'd1 && mobj_pick <= 6'd32);
    end
  end

  wire src_last0 = IN_W'(src_bytes[0]) == obj_len[src_next[0][0]] - src_pos[0];
  wire src_last1 = IN_W'(src_bytes[1]) == obj_len[src_next[1][0]] - src_pos[1];

  logic         pout_valid;
  logic [  3:0] pout_job;
  logic         pout_mig;
  logic         pout_fmt;
  logic         sobj_valid;
  logic [255:0] sobj_data;
  logic [  5:0] sobj_bytes;
  logic         sobj_last;
  logic [  3:0] sobj_job;
  logic [ 31:0] sobj_clen;
  logic         smobj_valid;
  logic [255:0] smobj_data;
  logic [  5:0] smobj_bytes;
  logic         smobj_last;
  logic [  3:0] smobj_job;
  logic [ 31:0] smobj_clen;
  logic [  3:0] busy;

  en_hfc dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .pin_valid   (pin_valid),
      .pin_ready   (pin_ready),
      .pin_job     ({3'd0, pin_idx}),
      .pin_k       (5'd4),
      .pin_m       (3'd2),
      .pin_l       (3'd0),
      .pin_profile (3'd0),
      .pin_unit    (2'd0),
      .pin_pool    (4'd0),
      .pin_tier    (2'd0),
      .pin_policy  (6'd0),
      .pin_len     (32'd0),
      .pin_ctime   (64'd0),
      .pin_rec     (64'd0),
      .pin_mig     (obj_mig[pin_idx]),
      .pin_fmt     (obj_fmt[pin_idx]),
      .pout_valid  (pout_valid),
      .pout_ready  (pout_ready),
      .pout_job    (pout_job),
      .pout_k      (),
      .pout_m      (),
      .pout_l      (),
      .pout_profile(),
      .pout_unit   (),
      .pout_pool   (),
      .pout_tier   (),
      .pout_policy (),
      .pout_len    (),
      .pout_ctime  (),
      .pout_rec    (),
      .pout_mig    (pout_mig),
      .pout_fmt    (pout_fmt),
      .obj_valid   (src_valid[0]),
      .obj_ready   (src_ready[0]),
      .obj_data    (src_data[0]),
      .obj_bytes   (src_bytes[0]),
      .obj_last    (src_last0),
      .obj_job     ({2'd0, src_next[0]}),
      .obj_clen    (32'd0),
      .mobj_valid  (src_valid[1]),
      .mobj_ready  (src_ready[1]),
      .mobj_data   (src_data[1]),
      .mobj_bytes  (src_bytes[1]),
      .mobj_last   (src_last1),
      .mobj_job    ({2'd0, src_next[1]}),
      .mobj_clen   (32'd0),
      .sobj_valid  (sobj_valid),
      .sobj_ready  (sobj_ready),
      .sobj_data   (sobj_data),
      .sobj_bytes  (sobj_bytes),
      .sobj_last   (sobj_last),
      .sobj_job    (sobj_job),
      .sobj_clen   (sobj_clen),
      .smobj_valid (smobj_valid),
      .smobj_ready (smobj_ready),
      .smobj_data  (smobj_data),
      .smobj_bytes (smobj_bytes),
      .smobj_last  (smobj_last),
      .smobj_job   (smobj_job),
      .smobj_clen  (smobj_clen),
      .busy        (busy)
  );

  // output side: the object in order, its place in it, the watched byte
  logic [1:0] out_obj = 2'd0;
  logic [POS_W-1:0] out_pos = '0;

  wire out_fire = sobj_valid && sobj_ready || smobj_valid && smobj_ready;
  wire out_mig = smobj_valid;
  wire [255:0] out_data = out_mig ? smobj_data : sobj_data;
  wire [5:0] out_bytes = out_mig ? smobj_bytes : sobj_bytes;
  wire out_last = out_mig ? smobj_last : sobj_last;
  wire [3:0] out_job = out_mig ? smobj_job : sobj_job;
  wire [31:0] out_clen = out_mig ? smobj_clen : sobj_clen;
  wire [0:0] out_idx = out_obj[0];
  wire [POS_W-1:0] word_end = out_pos + POS_W'(out_bytes);
  wire [POS_W-1:0] watch_lane = watch_pos - out_pos;
  wire watch_in_word = out_obj < 2'd2 && out_idx == watch_obj && watch_pos >= out_pos &&
                       watch_pos < word_end;

  always @(posedge clk) begin
    if (out_fire) begin
      out_pos <= out_last ? '0 : word_end;
      if (out_last) out_obj <= out_obj + 2'd1;
    end
    if (pout_valid && pout_ready) plans_out <= plans_out + 2'd1;
  end

  // every byte of every block leaves once and in order, objects end where their input ends
  always @(posedge clk) begin
    if (started && out_fire) begin
      a_obj_order : assert (out_obj < 2'd2 && out_mig == obj_mig[out_idx] && !obj_silent[out_idx] &&
                            out_job == {3'd0, out_idx});
      a_obj_bytes : assert (out_bytes >= 6'd1 && out_bytes <= 6'd32);
      a_obj_end : assert (word_end <= obj_out[out_idx] && out_last == (word_end == obj_out[out_idx]));
      a_obj_clen : assert (!out_last || out_clen == 32'(obj_out[out_idx]));
      a_obj_stream : assert (!watch_in_word || out_data[8*watch_lane[4:0]+:8] == out_byte(watch_obj, watch_pos));
    end
    if (started && pout_valid) begin
      a_plan_order : assert (plans_out < plans_in && pout_job == {3'd0, plans_out[0]} &&
                             pout_mig == obj_mig[plans_out[0]] && pout_fmt == obj_fmt[plans_out[0]]);
    end
    // an object is read only after its plan and every older plan's object
    if (started && src_valid[0] && src_ready[0]) begin
      a_read_order : assert (src_next[0] < plans_in && (src_next[0] == 2'd0 || in_done[0]));
    end
    if (started && src_valid[1] && src_ready[1]) begin
      a_mread_order : assert (src_next[1] < plans_in && (src_next[1] == 2'd0 || in_done[0]));
    end
  end

  // last word of the case
  wire case_end_now = started && out_fire && out_last && out_obj == 2'd1;

  always @(posedge clk) begin
    c_case_end : cover (case_end_now);
  end

  // bounded liveness: while the output of the oldest object still to leave stays ready and that
  // object is planned and taken whole or offered by its source, a word is taken or leaves at least
  // every STALL_MAX cycles
  logic [5:0] stall = 6'd0;

  wire src_take = src_valid[0] && src_ready[0] || src_valid[1] && src_ready[1];
  wire owed = out_obj < plans_in && (in_done[out_idx] || src_valid[obj_mig[out_idx]]);

  always @(posedge clk) begin
    if (!started || out_fire || src_take || !(obj_mig[out_idx] ? smobj_ready : sobj_ready) || !owed) begin
      stall <= 6'd0;
    end else begin
      stall <= stall + 6'd1;
    end
    if (started) begin
      a_no_stall : assert (stall < STALL_MAX);
    end
  end

endmodule
