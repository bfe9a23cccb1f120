module en_hfc_build (
    input clk,
    input rst_n,

    // a filled block
    input        start_valid,
    output       start_ready,
    input        start_parse,
    input [16:0] start_len,
    input [16:0] start_lit,
    input [16:0] start_seq,

    // histograms
    output         hist_rot,
    input  [179:0] hist_head,
    output reg     hist_done,

    // code tables
    input             tab_free,
    output reg        tab_valid,
    output reg        tab_cls,
    output reg [ 7:0] tab_sym,
    output reg [ 3:0] tab_len,
    output reg [10:0] tab_code,

    // result
    output reg         res_valid,
    input              res_ready,
    output reg         res_parse,
    output reg         res_keep,
    output reg [ 16:0] res_lit,
    output reg [ 16:0] res_seq,
    output reg [ 16:0] res_plen,
    output reg [191:0] res_slen
);

  // verilator lint_off UNUSEDPARAM
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer STREAMS = EN_ARC_STREAMS;
  localparam integer LIT_STREAMS = EN_ARC_LIT_STREAMS;
  localparam integer HEAD_W = 15;
  localparam integer BITS_W = 19;
  localparam integer SLEN_W = 16;
  localparam [16:0] DESC_BYTES = EN_ARC_DESC_BYTES[16:0];
  localparam [17:0] MARGIN = EN_ARC_MARGIN[17:0];
  localparam [8:0] STREAM_COUNT = STREAMS[8:0];

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_LOAD = 3'd1;
  localparam [2:0] S_CODE = 3'd2;
  localparam [2:0] S_WALK = 3'd3;
  localparam [2:0] S_SUM = 3'd4;
  localparam [2:0] S_TAB = 3'd5;
  localparam [2:0] S_RES = 3'd6;

  reg  [2:0] state;
  reg  [8:0] cycle;
  reg  [16:0] block_len;
  reg  [7:0] tab_index;
  reg        tab_cls_next;

  assign start_ready = (state == S_IDLE) && !res_valid;

  wire start_take = start_valid && start_ready;

  // class sums of the head symbol
  reg  [16:0] lit_head_sum;
  reg  [16:0] seq_head_sum;
  integer s;
  always @* begin
    lit_head_sum = 17'd0;
    seq_head_sum = 17'd0;
    for (s = 0; s < STREAMS; s = s + 1)
    if (s < LIT_STREAMS) lit_head_sum = lit_head_sum + {2'd0, hist_head[s*HEAD_W+:HEAD_W]};
    else seq_head_sum = seq_head_sum + {2'd0, hist_head[s*HEAD_W+:HEAD_W]};
  end

  assign hist_rot = (state == S_LOAD || state == S_WALK) && cycle < 9'd256;

  reg        load;
  reg [16:0] lit_load;
  reg [16:0] seq_load;
  wire       code_start = (state == S_LOAD) && cycle == 9'd257;
  wire       walk_step = (state == S_WALK) && cycle < 9'd256;
  wire       restart = (state == S_SUM) && cycle == 9'd12;
  wire       tab_step = (state == S_TAB) && tab_free;
  wire       lit_ready;
  wire       seq_ready;
  wire [3:0] lit_len;
  wire [3:0] seq_len;
  wire [10:0] lit_code;
  wire [10:0] seq_code;

  en_hfc_build_code u_lit (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (start_take),
      .load      (load),
      .load_count(lit_load),
      .start     (code_start),
      .ready     (lit_ready),
      .step      (walk_step || (tab_step && !tab_cls_next)),
      .restart   (restart),
      .head_len  (lit_len),
      .head_code (lit_code)
  );

  en_hfc_build_code u_seq (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (start_take),
      .load      (load),
      .load_count(seq_load),
      .start     (code_start),
      .ready     (seq_ready),
      .step      (walk_step || (tab_step && tab_cls_next)),
      .restart   (restart),
      .head_len  (seq_len),
      .head_code (seq_code)
  );

  // stream bits, sum of count times length
  reg              walk_head_valid;
  reg [      179:0] walk_head;
  reg [       3:0] walk_lit_len;
  reg [       3:0] walk_seq_len;
  reg              product_valid;
  reg [BITS_W-1:0] product   [0:STREAMS-1];
  reg [BITS_W-1:0] stream_bits[0:STREAMS-1];
  reg [      17:0] plen_sum;
  wire [BITS_W-1:0] bits_now = stream_bits[cycle[3:0]];
  wire [SLEN_W-1:0] bytes_now = bits_now[BITS_W-1:3] + {15'd0, bits_now[2:0] != 3'd0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state           <= S_IDLE;
      cycle           <= 9'd0;
      block_len       <= 17'd0;
      load            <= 1'b0;
      lit_load        <= 17'd0;
      seq_load        <= 17'd0;
      walk_head_valid <= 1'b0;
      walk_head       <= 180'd0;
      walk_lit_len    <= 4'd0;
      walk_seq_len    <= 4'd0;
      product_valid   <= 1'b0;
      tab_index       <= 8'd0;
      tab_cls_next    <= 1'b0;
      plen_sum        <= 18'd0;
      hist_done       <= 1'b0;
      res_valid       <= 1'b0;
      res_parse       <= 1'b0;
      res_keep        <= 1'b0;
      res_lit         <= 17'd0;
      res_seq         <= 17'd0;
      res_plen        <= 17'd0;
      res_slen        <= 192'd0;
      for (s = 0; s < STREAMS; s = s + 1) begin
        product[s]     <= {BITS_W{1'b0}};
        stream_bits[s] <= {BITS_W{1'b0}};
      end
    end else begin
      hist_done <= 1'b0;
      load      <= (state == S_LOAD) && cycle < 9'd256;
      lit_load  <= lit_head_sum;
      seq_load  <= seq_head_sum;
      if (res_valid && res_ready) res_valid <= 1'b0;

      // walk pipeline
      walk_head_valid <= walk_step;
      walk_head       <= hist_head;
      walk_lit_len    <= lit_len;
      walk_seq_len    <= seq_len;
      product_valid   <= walk_head_valid;
      for (s = 0; s < STREAMS; s = s + 1) begin
        product[s] <= {{(BITS_W - HEAD_W) {1'b0}}, walk_head[s*HEAD_W+:HEAD_W]}
            * {{(BITS_W - 4) {1'b0}}, (s < LIT_STREAMS) ? walk_lit_len : walk_seq_len};
        if (product_valid) stream_bits[s] <= stream_bits[s] + product[s];
      end

      case (state)
        S_IDLE:
        if (start_take) begin
          block_len <= start_len;
          res_parse <= start_parse;
          res_keep  <= 1'b0;
          res_lit   <= start_lit;
          res_seq   <= start_seq;
          res_plen  <= 17'd0;
          res_slen  <= 192'd0;
          cycle     <= 9'd0;
          for (s = 0; s < STREAMS; s = s + 1) stream_bits[s] <= {BITS_W{1'b0}};
          if (start_parse) state <= S_LOAD;
          else begin
            hist_done <= 1'b1;
            res_valid <= 1'b1;
          end
        end

        S_LOAD: begin
          cycle <= cycle + 9'd1;
          if (code_start) state <= S_CODE;
        end

        S_CODE:
        if (lit_ready && seq_ready) begin
          state <= S_WALK;
          cycle <= 9'd0;
        end

        S_WALK: begin
          cycle <= cycle + 9'd1;
          if (cycle == 9'd255) hist_done <= 1'b1;
          if (cycle == 9'd258) begin
            state    <= S_SUM;
            cycle    <= 9'd0;
            plen_sum <= {1'b0, DESC_BYTES};
          end
        end

        // descriptor plus stream bytes, one stream per cycle
        S_SUM: begin
          cycle <= cycle + 9'd1;
          if (cycle < STREAM_COUNT) begin
            plen_sum <= plen_sum + {2'b00, bytes_now};
            res_slen[cycle[3:0]*SLEN_W+:SLEN_W] <= bytes_now;
          end else begin
            res_plen <= plen_sum[16:0];
            if (plen_sum + MARGIN <= {1'b0, block_len}) begin
              res_keep     <= 1'b1;
              state        <= S_TAB;
              tab_index    <= 8'd0;
              tab_cls_next <= 1'b0;
            end else begin
              state     <= S_IDLE;
              res_valid <= 1'b1;
            end
          end
        end

        S_TAB:
        if (tab_free) begin
          tab_index <= tab_index + 8'd1;
          if (tab_index == 8'd255) begin
            tab_cls_next <= 1'b1;
            if (tab_cls_next) state <= S_RES;
          end
        end

        // the last table write leaves ahead of the result
        S_RES: begin
          state     <= S_IDLE;
          res_valid <= 1'b1;
        end

        default: state <= S_IDLE;
      endcase
    end
  end

  // table writes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tab_valid <= 1'b0;
      tab_cls   <= 1'b0;
      tab_sym   <= 8'd0;
      tab_len   <= 4'd0;
      tab_code  <= 11'd0;
    end else begin
      tab_valid <= tab_step;
      tab_cls   <= tab_cls_next;
      tab_sym   <= tab_index;
      tab_len   <= tab_cls_next ? seq_len : lit_len;
      tab_code  <= tab_cls_next ? seq_code : lit_code;
    end
  end

endmodule
