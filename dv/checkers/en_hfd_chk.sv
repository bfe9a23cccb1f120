module en_hfd_chk #(
    parameter int USER_W = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic              in_valid,
    input logic              in_ready,
    input logic [     255:0] in_data,
    input logic [       5:0] in_bytes,
    input logic              in_last,
    input logic              in_decode,
    input logic [USER_W-1:0] in_user,
    input logic              out_valid,
    input logic              out_ready,
    input logic [     255:0] out_data,
    input logic [       5:0] out_bytes,
    input logic              out_last,
    input logic [USER_W-1:0] out_user,
    input logic              out_bad,
    input logic [       3:0] out_rej,
    input logic [       1:0] buf_busy,
    input logic [       1:0] arc_count
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // handshakes
  a_out_hold :
  assert property (out_valid && !out_ready |=> out_valid)
  else $error("en_hfd: out_valid dropped before out_ready");
  a_out_stable :
  assert property (out_valid && !out_ready |=> $stable(
      {out_data, out_bytes, out_last, out_user, out_bad, out_rej}
  ))
  else $error("en_hfd: output word changed while it waited");
  a_in_hold :
  assume property (in_valid && !in_ready |=> in_valid && $stable(
      {in_data, in_bytes, in_last, in_decode, in_user}
  ));
  a_in_bytes :
  assume property (in_valid |-> in_bytes >= 6'd1 && in_bytes <= 6'd32);

  // word rules
  a_out_bytes :
  assert property (out_valid |-> out_bytes >= 6'd1 && out_bytes <= 6'd32)
  else $error("en_hfd: output word of %0d bytes", out_bytes);
  a_bad_rej :
  assert property (out_valid |-> out_bad == (out_rej != 4'd0))
  else $error("en_hfd: bad %0b with rej %0d", out_bad, out_rej);
  a_rej_kind :
  assert property (out_valid |-> out_rej <= 4'd10)
  else $error("en_hfd: rej %0d is no kind", out_rej);
  a_arc_count :
  assert property (arc_count <= 2'd2)
  else $error("en_hfd: %0d archive blocks held", arc_count);

  // block framing of both streams
  typedef struct {
    logic [63:0] hdr;
    bit          arc;
    bit          broken;
    int          n;
  } block_t;

  typedef struct {
    bit decode;
    int user;
  } object_t;

  object_t        in_objects      [$];
  block_t         in_blocks       [$];
  bit             in_first;
  bit             in_decoding;
  int             in_mode;
  int             in_hdr_count;
  logic    [63:0] in_hdr;
  int             in_remain;
  int             in_pay_pos;
  bit             in_arc;

  bit             out_first;
  bit             out_decoding;
  int             out_mode;
  int             out_hdr_count;
  logic    [63:0] out_hdr;
  int             out_remain;
  bit             out_block_lane0;
  int             out_user_now;
  string          why;

  localparam int MODE_WORD = 0;
  localparam int MODE_HDR = 1;
  localparam int MODE_PAY = 2;
  localparam int MODE_REST = 3;

  function automatic bit frame_bad(logic [63:0] hdr);
    int slen = int'(hdr[16:0]);
    return slen == 0 || slen > 65536 || (hdr[30] && hdr[31]);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_objects.delete();
      in_blocks.delete();
      in_first  = 1'b1;
      out_first = 1'b1;
    end else begin

      // input side
      if (in_valid && in_ready) begin
        if (in_first) begin
          automatic object_t o;
          o.decode = in_decode;
          o.user   = int'(in_user);
          in_objects.push_back(o);
          in_decoding = in_decode;
          in_mode = in_decode ? MODE_HDR : MODE_WORD;
          in_hdr_count = 0;
          in_hdr = 64'd0;
        end
        for (int i = 0; i < in_bytes; i++) begin
          automatic logic [7:0] value = in_data[8*i+:8];
          if (in_mode == MODE_HDR) begin
            in_hdr[8*in_hdr_count+:8] = value;
            in_hdr_count++;
            if (in_hdr_count == 8) begin
              automatic block_t blk;
              blk.hdr = in_hdr;
              blk.broken = frame_bad(in_hdr);
              blk.arc = in_hdr[30] && !in_hdr[31] && !blk.broken;
              blk.n = -1;
              in_blocks.push_back(blk);
              in_hdr_count = 0;
              in_hdr = 64'd0;
              in_remain = int'(blk.hdr[16:0]);
              in_pay_pos = 0;
              in_arc = blk.arc;
              in_mode = blk.broken ? MODE_REST : MODE_PAY;
            end
          end else if (in_mode == MODE_PAY) begin
            if (in_arc && in_pay_pos >= 1 && in_pay_pos <= 3) begin
              if (in_pay_pos == 1) in_blocks[$].n = 0;
              in_blocks[$].n = in_blocks[$].n | (int'(value) << (8 * (in_pay_pos - 1)));
            end
            in_pay_pos++;
            in_remain--;
            if (in_remain == 0) in_mode = MODE_HDR;
          end
        end
        in_first = in_last;
      end

      // output side
      if (out_valid && out_ready) begin
        if (out_first) begin
          if (in_objects.size() == 0) begin
            $error("en_hfd: output object without an input object");
          end else begin
            automatic object_t o = in_objects.pop_front();
            out_decoding = o.decode;
            out_user_now = o.user;
            out_mode = o.decode ? MODE_HDR : MODE_WORD;
            out_hdr_count = 0;
            out_hdr = 64'd0;
          end
        end
        if (int'(out_user) != out_user_now) begin
          $error("en_hfd: user %0h on a word of an object of user %0h", out_user, out_user_now);
        end
        for (int i = 0; i < out_bytes; i++) begin
          automatic logic [7:0] value = out_data[8*i+:8];
          if (out_mode == MODE_HDR) begin
            if (out_hdr_count == 0) out_block_lane0 = (i == 0);
            out_hdr[8*out_hdr_count+:8] = value;
            out_hdr_count++;
            if (out_hdr_count == 8) begin
              if (in_blocks.size() == 0) begin
                $error("en_hfd: output block without an input block");
              end else begin
                automatic block_t blk = in_blocks.pop_front();
                if (blk.arc && out_hdr != blk.hdr) begin
                  if (out_hdr[30] || int'(out_hdr[16:0]) != blk.n || out_hdr[63:32] != blk.hdr[63:32])
                    $error(
                        "en_hfd: decoded header %h for archive header %h of n %0d",
                        out_hdr,
                        blk.hdr,
                        blk.n
                    );
                end else if (!blk.arc && out_hdr != blk.hdr) begin
                  $error("en_hfd: header %h left as %h", blk.hdr, out_hdr);
                end
              end
              out_hdr_count = 0;
              out_remain = int'(out_hdr[16:0]);
              out_mode = frame_bad(out_hdr) ? MODE_REST : MODE_PAY;
              out_hdr = 64'd0;
            end
          end else if (out_mode == MODE_PAY) begin
            out_remain--;
            if (out_remain == 0) begin
              out_mode = MODE_HDR;
              if (i != int'(out_bytes) - 1 && out_bad) begin
                $error("en_hfd: bad word holds bytes after its block");
              end
            end
          end
        end
        if (out_bad) begin
          if (!out_decoding || out_mode != MODE_HDR || out_hdr_count != 0) begin
            $error("en_hfd: bad on a word that does not end a block");
          end else if (!out_block_lane0) begin
            $error("en_hfd: bad block shares its first word with the block before");
          end
        end
        if (out_last) begin
          if (out_decoding && out_mode == MODE_PAY && out_remain != 0 && out_bad) begin
            $error("en_hfd: partial block marked bad");
          end
        end
        out_first = out_last;
      end
    end
  end

  // block order: every output byte is an input byte of its object in order, or a byte of the
  // decoded form of a whole archive block, and every input byte is accounted for at the end
  typedef struct {
    bit  decode;
    bit  done;
    byte unsigned data[$];
  } stream_t;

  localparam int WALK_HDR = 0;
  localparam int WALK_COPY = 1;
  localparam int WALK_DECODED = 2;

  stream_t      streams    [$];
  bit           walk_first;
  bit           walk_in_first;
  int           walk_mode;
  int           walk_left;
  int           walk_at;
  logic  [63:0] walk_in_hdr;
  logic  [63:0] walk_out_hdr;
  int           walk_hdr_count;
  byte unsigned walk_hdr_bytes[8];
  bit           stream_ok;
  bit           stream_end_ok;
  string        stream_why;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      streams.delete();
      walk_first    = 1'b1;
      walk_in_first = 1'b1;
      stream_ok     = 1'b1;
      stream_end_ok = 1'b1;
    end else begin
      stream_ok     = 1'b1;
      stream_end_ok = 1'b1;
      if (in_valid && in_ready) begin
        if (walk_in_first) begin
          automatic stream_t st;
          st.decode = in_decode;
          st.done   = 1'b0;
          streams.push_back(st);
        end
        for (int i = 0; i < in_bytes; i++) streams[$].data.push_back(in_data[8*i+:8]);
        streams[$].done = in_last;
        walk_in_first = in_last;
      end

      if (out_valid && out_ready && streams.size() > 0) begin
        if (walk_first) begin
          walk_mode = streams[0].decode ? WALK_HDR : WALK_COPY;
          walk_left = -1;
          walk_at = 0;
          walk_hdr_count = 0;
        end
        for (int i = 0; i < out_bytes; i++) begin
          automatic byte unsigned value = out_data[8*i+:8];
          if (walk_mode == WALK_HDR) begin
            walk_hdr_bytes[walk_hdr_count] = value;
            walk_out_hdr[8*walk_hdr_count+:8] = value;
            walk_hdr_count++;
            if (walk_hdr_count == 8) begin
              walk_hdr_count = 0;
              if (walk_at + 8 > streams[0].data.size()) begin
                stream_ok = 1'b0;
                stream_why = "output header ahead of its input";
              end else begin
                automatic int slen;
                automatic int at;
                for (int j = 0; j < 8; j++) walk_in_hdr[8*j+:8] = streams[0].data[walk_at+j];
                slen = int'(walk_in_hdr[16:0]);
                at = walk_at + 8;
                if (walk_out_hdr == walk_in_hdr) begin
                  walk_at += 8;
                  walk_mode = WALK_COPY;
                  walk_left = frame_bad(walk_in_hdr) ? -1 : slen;
                  if (walk_left == 0) walk_mode = WALK_HDR;
                end else if (frame_bad(walk_in_hdr) || !walk_in_hdr[30] || walk_in_hdr[31] ||
                             slen < 4 || at + slen > streams[0].data.size() ||
                             walk_out_hdr[30] || walk_out_hdr[29:17] != 13'd0 ||
                             walk_out_hdr[31] != streams[0].data[at][0] ||
                             walk_out_hdr[63:32] != walk_in_hdr[63:32] ||
                             int'(walk_out_hdr[16:0]) != (int'(streams[0].data[at+1]) |
                                 (int'(streams[0].data[at+2]) << 8) |
                                 (int'(streams[0].data[at+3]) << 16))) begin
                  stream_ok = 1'b0;
                  $sformat(stream_why, "header %h left as %h", walk_in_hdr, walk_out_hdr);
                end else begin
                  walk_at += 8 + slen;
                  walk_left = int'(walk_out_hdr[16:0]);
                  walk_mode = (walk_left == 0) ? WALK_HDR : WALK_DECODED;
                end
              end
            end
          end else if (walk_mode == WALK_COPY) begin
            if (walk_at >= streams[0].data.size() || streams[0].data[walk_at] != value) begin
              stream_ok = 1'b0;
              $sformat(stream_why, "byte %0d of the object differs or was never taken", walk_at);
            end
            walk_at++;
            if (walk_left > 0) begin
              walk_left--;
              if (walk_left == 0) walk_mode = WALK_HDR;
            end
          end else begin
            walk_left--;
            if (walk_left == 0) walk_mode = WALK_HDR;
          end
        end

        // at the object's end every input byte has left, in a block cut short only by the end
        if (out_last) begin
          if (!streams[0].done || walk_at + walk_hdr_count != streams[0].data.size() ||
              walk_mode == WALK_DECODED) begin
            stream_end_ok = 1'b0;
            $sformat(stream_why, "object ended after %0d of %0d input bytes", walk_at + walk_hdr_count,
                     streams[0].data.size());
          end
          for (int j = 0; j < walk_hdr_count; j++) begin
            if (walk_at + j >= streams[0].data.size() || walk_hdr_bytes[j] != streams[0].data[walk_at+j]) begin
              stream_end_ok = 1'b0;
              stream_why = "cut header left changed";
            end
          end
          void'(streams.pop_front());
        end
        walk_first = out_last;
      end
    end
  end

  a_obj_stream :
  assert property (stream_ok)
  else $error("en_hfd: %s", stream_why);
  a_obj_end :
  assert property (stream_end_ok)
  else $error("en_hfd: %s", stream_why);

  // no deadlock: while the output is ready and the oldest object still to leave is taken whole or
  // offered, a word is taken or leaves within STALL_MAX cycles, twice the cycle bound of the
  // largest archive block
  localparam int STALL_MAX = 131072;

  int stall;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall <= 0;
    end else if (out_valid && out_ready || in_valid && in_ready || !out_ready ||
                 !(streams.size() > 0 && streams[0].done || in_valid)) begin
      stall <= 0;
    end else begin
      stall <= stall + 1;
    end
  end

  a_no_stall :
  assert property (stall < STALL_MAX)
  else $error("en_hfd: nothing taken or emitted for %0d cycles with the output ready", stall);

endmodule



bind en_hfd en_hfd_chk #(
    .USER_W(USER_W)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .in_bytes(in_bytes),
    .in_last(in_last),
    .in_decode(in_decode),
    .in_user(in_user),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .out_bytes(out_bytes),
    .out_last(out_last),
    .out_user(out_user),
    .out_bad(out_bad),
    .out_rej(out_rej),
    .buf_busy(hfd_buf_busy),
    .arc_count(hfd_arc_count)
);
