module en_lzd_plan (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         start,
    input  wire [  3:0] seg_valid,
    output wire         seg_ready,
    input  wire [151:0] seg_data,
    input  wire         pass_ready,
    output reg          pass_valid,
    output reg  [ 12:0] pass_lane,
    output reg  [  3:0] pass_js,
    output reg  [  4:0] pass_je,
    output reg          pass_m1v,
    output reg  [  3:0] pass_m1j,
    output reg  [  4:0] pass_m1c,
    output reg  [ 15:0] pass_m1off,
    output reg          pass_m2v,
    output reg  [  3:0] pass_m2j,
    output reg  [  4:0] pass_m2c,
    output reg  [ 15:0] pass_m2off,
    output reg  [ 16:0] pass_lit,
    output reg  [  4:0] pass_nlit,
    output reg          pass_end,
    output reg  [  2:0] pass_err
);

  localparam integer DEPTH = 16;
  localparam integer PTR_W = 4;
  localparam [1:0] SEG_LIT = 2'd0;
  localparam [1:0] SEG_MATCH = 2'd1;
  localparam [1:0] SEG_END = 2'd2;

  // segment entry fields
  localparam integer SEG_W = 38;
  localparam integer KIND_HI = 1;
  localparam integer LEN_LO = 2;
  localparam integer LEN_HI = 18;
  localparam integer OFF_LO = 19;
  localparam integer OFF_HI = 34;
  localparam integer ERR_LO = 35;
  localparam integer ERR_HI = 37;

  // segment queue, three entries visible
  reg [37:0] sq_mem[0:DEPTH-1];
  reg [4:0] sq_count;
  reg [PTR_W-1:0] sq_rd;
  reg [PTR_W-1:0] sq_wr;
  reg [1:0] sq_pop;

  // segments are registered on entry, so the parser's late decision does not reach the count
  reg [3:0] sq_in_valid;
  reg [151:0] sq_in_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_in_valid <= 4'd0;
    end else begin
      sq_in_valid <= seg_valid;
    end
  end

  always @(posedge clk) begin
    sq_in_data <= seg_data;
  end

  wire [ 2:0] sq_push_count = {2'd0, sq_in_valid[0]} + {2'd0, sq_in_valid[1]} +
      {2'd0, sq_in_valid[2]} + {2'd0, sq_in_valid[3]};
  wire [37:0] sq_e0 = sq_mem[sq_rd];
  wire [37:0] sq_e1 = sq_mem[sq_rd+4'd1];
  wire [37:0] sq_e2 = sq_mem[sq_rd+4'd2];
  wire sq_v0 = (sq_count != 5'd0);
  wire sq_v1 = (sq_count > 5'd1);
  wire sq_v2 = (sq_count > 5'd2);

  // room for the four entries in the input register and four more keeps the ready free of
  // the valid
  assign seg_ready = (sq_count <= 5'd8);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_count <= 5'd0;
      sq_rd    <= {PTR_W{1'b0}};
      sq_wr    <= {PTR_W{1'b0}};
    end else begin
      sq_count <= sq_count + {2'd0, sq_push_count} - {3'd0, sq_pop};
      sq_rd    <= sq_rd + {2'd0, sq_pop};
      sq_wr    <= sq_wr + {1'b0, sq_push_count};
    end
  end

  // valid entries are written in order at the next free places
  reg [PTR_W-1:0] sq_slot[0:3];
  integer entry;
  always @(*) begin
    sq_slot[0] = sq_wr;
    for (entry = 1; entry < 4; entry = entry + 1) begin
      sq_slot[entry] = sq_slot[entry-1] + {{(PTR_W - 1) {1'b0}}, sq_in_valid[entry-1]};
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < 4; entry = entry + 1) begin
      if (sq_in_valid[entry]) begin
        sq_mem[sq_slot[entry]] <= sq_in_data[entry*SEG_W+:SEG_W];
      end
    end
  end



  // planner state
  reg [16:0] pl_out;
  reg [16:0] pl_lit_base;
  reg [ 4:0] pl_lit_step;
  reg [16:0] pl_rem;
  reg pl_part;
  reg pl_run;

  wire [1:0] pl_k0 = sq_e0[KIND_HI:0];
  wire [1:0] pl_k1 = sq_e1[KIND_HI:0];
  wire [1:0] pl_k2 = sq_e2[KIND_HI:0];
  wire [16:0] pl_len0 = pl_part ? pl_rem : sq_e0[LEN_HI:LEN_LO];
  wire [16:0] pl_len1 = sq_e1[LEN_HI:LEN_LO];
  wire [16:0] pl_len2 = sq_e2[LEN_HI:LEN_LO];
  wire [15:0] pl_off0 = sq_e0[OFF_HI:OFF_LO];
  wire [15:0] pl_off1 = sq_e1[OFF_HI:OFF_LO];
  wire [15:0] pl_off2 = sq_e2[OFF_HI:OFF_LO];
  wire [2:0] pl_err0 = sq_e0[ERR_HI:ERR_LO];
  wire [2:0] pl_err1 = sq_e1[ERR_HI:ERR_LO];
  wire [2:0] pl_err2 = sq_e2[ERR_HI:ERR_LO];
  wire [4:0] pl_room0 = 5'd16 - {1'b0, pl_out[3:0]};
  wire [16:0] pl_lit = pl_lit_base + {12'd0, pl_lit_step};

  // pieces of the pass
  wire pl_f0 = (pl_len0 <= {12'd0, pl_room0});
  wire [4:0] pl_c0 = pl_f0 ? pl_len0[4:0] : pl_room0;
  wire [4:0] pl_room1 = pl_room0 - pl_c0;
  wire pl_t1 = pl_f0 && (pl_room1 != 5'd0) && sq_v1 && (pl_k1 != SEG_END);
  wire pl_f1 = (pl_len1 <= {12'd0, pl_room1});
  wire [4:0] pl_c1 = pl_t1 ? (pl_f1 ? pl_len1[4:0] : pl_room1) : 5'd0;
  wire [4:0] pl_room2 = pl_room1 - pl_c1;
  wire pl_three_match = (pl_k0 == SEG_MATCH) && (pl_k1 == SEG_MATCH) && (pl_k2 == SEG_MATCH);
  wire        pl_t2 = pl_t1 && pl_f1 && (pl_room2 != 5'd0) && sq_v2 && (pl_k2 != SEG_END) &&
      !pl_three_match;
  wire pl_f2 = (pl_len2 <= {12'd0, pl_room2});
  wire [4:0] pl_c2 = pl_t2 ? (pl_f2 ? pl_len2[4:0] : pl_room2) : 5'd0;

  wire pl_is_end = (pl_k0 == SEG_END);

  // an end right behind the last piece closes this pass
  wire pl_end1 = !pl_is_end && pl_f0 && !pl_t1 && sq_v1 && (pl_k1 == SEG_END);
  wire pl_end2 = pl_t1 && pl_f1 && !pl_t2 && sq_v2 && (pl_k2 == SEG_END);
  wire pl_end = pl_is_end || pl_end1 || pl_end2;
  wire pl_go = pl_run && sq_v0 && (!pass_valid || pass_ready);
  wire [4:0] pl_used = pl_is_end ? 5'd0 : pl_c0 + pl_c1 + pl_c2;
  wire [4:0] pl_lit0 = (pl_k0 == SEG_LIT) ? pl_c0 : 5'd0;
  wire [4:0] pl_lit1 = (pl_k1 == SEG_LIT) ? pl_c1 : 5'd0;
  wire [4:0] pl_lit2 = (pl_k2 == SEG_LIT) ? pl_c2 : 5'd0;
  wire [4:0] pl_nlit = pl_is_end ? 5'd0 : pl_lit0 + pl_lit1 + pl_lit2;

  // first and second match among the pieces
  wire [4:0] pl_j0 = {1'b0, pl_out[3:0]};
  wire [3:0] pl_j1 = pl_out[3:0] + pl_c0[3:0];
  wire [3:0] pl_j2 = pl_j1 + pl_c1[3:0];
  wire pl_m0 = !pl_is_end && (pl_k0 == SEG_MATCH);
  wire pl_m1 = pl_t1 && (pl_k1 == SEG_MATCH);
  wire pl_m2 = pl_t2 && (pl_k2 == SEG_MATCH);

  always @(*) begin
    sq_pop = 2'd0;
    if (pl_go) begin
      if (pl_is_end) begin
        sq_pop = 2'd1;
      end else if (pl_end1) begin
        sq_pop = 2'd2;
      end else if (pl_end2 || pl_t2) begin
        sq_pop = (pl_end2 || pl_f2) ? 2'd3 : 2'd2;
      end else if (pl_t1) begin
        sq_pop = pl_f1 ? 2'd2 : 2'd1;
      end else begin
        sq_pop = pl_f0 ? 2'd1 : 2'd0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pl_run  <= 1'b0;
      pl_part <= 1'b0;
      pl_out  <= 17'd0;
      pl_rem  <= 17'd0;
    end else if (start) begin
      pl_run  <= 1'b1;
      pl_part <= 1'b0;
      pl_out  <= 17'd0;
    end else if (pl_go) begin
      pl_out <= pl_out + {12'd0, pl_used};
      if (pl_end) begin
        pl_run  <= 1'b0;
        pl_part <= 1'b0;
      end else if (pl_t2) begin
        pl_part <= !pl_f2;
        pl_rem  <= pl_len2 - {12'd0, pl_c2};
      end else if (pl_t1) begin
        pl_part <= !pl_f1;
        pl_rem  <= pl_len1 - {12'd0, pl_c1};
      end else begin
        pl_part <= !pl_f0;
        pl_rem  <= pl_len0 - {12'd0, pl_c0};
      end
    end
  end

  // pass register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_valid <= 1'b0;
    end else if (start) begin
      pass_valid <= 1'b0;
    end else if (pl_go) begin
      pass_valid <= 1'b1;
    end else if (pass_ready) begin
      pass_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (pl_go) begin
      pass_lane <= pl_out[16:4];
      pass_js <= pl_out[3:0];
      pass_je <= pl_j0 + pl_used;
      pass_lit <= pl_lit;
      pass_nlit <= pl_nlit;
      pass_end <= pl_end;
      pass_err <= pl_end1 ? pl_err1 : pl_end2 ? pl_err2 : pl_err0;
      pass_m1v <= pl_m0 || pl_m1 || pl_m2;
      pass_m2v <= (pl_m0 && (pl_m1 || pl_m2)) || (pl_m1 && pl_m2);
      pass_m1j <= pl_m0 ? pl_j0[3:0] : pl_m1 ? pl_j1 : pl_j2;
      pass_m1c <= pl_m0 ? pl_c0 : pl_m1 ? pl_c1 : pl_c2;
      pass_m1off <= pl_m0 ? pl_off0 : pl_m1 ? pl_off1 : pl_off2;
      pass_m2j <= (pl_m0 && pl_m1) ? pl_j1 : pl_j2;
      pass_m2c <= (pl_m0 && pl_m1) ? pl_c1 : pl_c2;
      pass_m2off <= (pl_m0 && pl_m1) ? pl_off1 : pl_off2;
    end
  end

  // the literal count takes last pass's step at its use, off the path from the queue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pl_lit_base <= 17'd0;
      pl_lit_step <= 5'd0;
    end else if (start) begin
      pl_lit_base <= 17'd0;
      pl_lit_step <= 5'd0;
    end else if (pl_go) begin
      pl_lit_base <= pl_lit;
      pl_lit_step <= pl_nlit;
    end
  end

endmodule
