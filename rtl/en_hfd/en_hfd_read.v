module en_hfd_read (
    input clk,
    input rst_n,

    input          start,
    input  [203:0] start_off,
    input  [203:0] start_len,
    output         done,

    // block buffer reads
    output         rd_en,
    output [ 10:0] rd_addr,
    input  [255:0] rd_data,

    // stream words to the decoders
    output [ 11:0] sin_valid,
    input  [ 11:0] sin_ready,
    output [383:0] sin_data,
    output [ 35:0] sin_bytes,
    output [ 11:0] sin_last
);

  localparam integer STREAMS = 12;

  wire [STREAMS-1:0] req;
  wire [STREAMS-1:0] grant;
  reg [STREAMS-1:0] read_grant_s1;
  reg [10:0] read_addr;
  integer g;

  en_arb_rr #(
      .N(STREAMS)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .grant  (grant),
      .advance(1'b1)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_grant_s1 <= {STREAMS{1'b0}};
    end else begin
      read_grant_s1 <= grant;
    end
  end

  wire [STREAMS*11-1:0] fetch_addr;
  wire [STREAMS-1:0] stream_idle;

  always @(*) begin
    read_addr = 11'd0;
    for (g = 0; g < STREAMS; g = g + 1) begin
      if (grant[g]) begin
        read_addr = read_addr | fetch_addr[11*g+:11];
      end
    end
  end

  assign rd_en = |grant;
  assign rd_addr = read_addr;
  assign done = &stream_idle;

  genvar s;
  generate
    for (s = 0; s < STREAMS; s = s + 1) begin : g_stream
      reg [16:0] read_pos;
      reg [16:0] read_left;
      reg [10:0] read_fetch;
      reg [10:0] read_fetch_last;
      reg read_more;
      reg read_pend;
      reg read_v0;
      reg read_v1;
      reg [255:0] read_line0;
      reg [255:0] read_line1;

      wire [16:0] off = start_off[17*s+:17];
      wire [16:0] len = start_len[17*s+:17];
      // verilator lint_off UNUSEDSIGNAL
      // only the line number of the last byte is kept
      wire [16:0] end_byte = off + len - 17'd1;
      // verilator lint_on UNUSEDSIGNAL

      wire [4:0] lane = read_pos[4:0];
      wire [2:0] count = (read_left > 17'd4) ? 3'd4 : read_left[2:0];
      wire [5:0] reach = {1'b0, lane} + {3'b000, count};
      wire emit_ok = (read_left != 0) && read_v0 && ((reach <= 6'd32) || read_v1);
      wire emit = emit_ok && sin_ready[s];
      wire pop = emit && (reach >= 6'd32);
      wire arrive = read_grant_s1[s];

      wire [511:0] window = {read_line1, read_line0};
      wire [31:0] word = window[{1'b0, lane, 3'b000}+:32];

      assign req[s] = read_more && !read_pend && !(read_v0 && read_v1);
      assign fetch_addr[11*s+:11] = read_fetch;
      assign stream_idle[s] = (read_left == 0) && !read_more && !read_pend;

      assign sin_valid[s] = emit_ok;
      assign sin_data[32*s+:32] = {word[7:0], word[15:8], word[23:16], word[31:24]};
      assign sin_bytes[3*s+:3] = count;
      assign sin_last[s] = (read_left <= 17'd4);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read_pos <= 17'd0;
          read_left <= 17'd0;
          read_fetch <= 11'd0;
          read_fetch_last <= 11'd0;
          read_more <= 1'b0;
          read_pend <= 1'b0;
          read_v0 <= 1'b0;
          read_v1 <= 1'b0;
        end else if (start) begin
          read_pos <= off;
          read_left <= len;
          read_fetch <= off[15:5];
          read_fetch_last <= end_byte[15:5];
          read_more <= (len != 0);
          read_pend <= 1'b0;
          read_v0 <= 1'b0;
          read_v1 <= 1'b0;
        end else begin
          if (grant[s]) begin
            read_pend  <= 1'b1;
            read_fetch <= read_fetch + 11'd1;
            read_more  <= (read_fetch != read_fetch_last);
          end else if (arrive) begin
            read_pend <= 1'b0;
          end

          if (emit) begin
            read_pos  <= read_pos + {14'd0, count};
            read_left <= read_left - {14'd0, count};
          end

          // slot 0 is the line that holds read_pos
          if (pop) begin
            read_v0 <= read_v1 || arrive;
            read_v1 <= read_v1 && arrive;
          end else if (arrive) begin
            read_v0 <= 1'b1;
            read_v1 <= read_v0;
          end
        end
      end

      always @(posedge clk) begin
        if (pop) begin
          read_line0 <= read_v1 ? read_line1 : rd_data;
          if (arrive) begin
            read_line1 <= rd_data;
          end
        end else if (arrive) begin
          if (read_v0) begin
            read_line1 <= rd_data;
          end else begin
            read_line0 <= rd_data;
          end
        end
      end
    end
  endgenerate

endmodule
