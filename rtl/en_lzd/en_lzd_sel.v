module en_lzd_sel (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire        pass_valid,
    output wire        pass_ready,
    input  wire [12:0] pass_lane,
    input  wire [ 3:0] pass_js,
    input  wire [ 4:0] pass_je,
    input  wire        pass_m1v,
    input  wire [ 3:0] pass_m1j,
    input  wire [ 4:0] pass_m1c,
    input  wire [15:0] pass_m1off,
    input  wire        pass_m2v,
    input  wire [ 3:0] pass_m2j,
    input  wire [ 4:0] pass_m2c,
    input  wire [15:0] pass_m2off,
    input  wire [16:0] pass_lit,
    input  wire [ 4:0] pass_nlit,
    input  wire        pass_end,
    input  wire [ 2:0] pass_err,
    input  wire        sel_ready,
    output reg         sel_valid,
    output reg  [12:0] sel_lane,
    output reg  [ 3:0] sel_js,
    output reg  [ 4:0] sel_je,
    output reg  [16:0] sel_lit,
    output reg  [ 4:0] sel_nlit,
    output reg         sel_end,
    output reg  [ 2:0] sel_err,
    output reg  [31:0] sel_src,
    output reg  [95:0] sel_idx,
    output reg  [10:0] sel_row1,
    output reg  [10:0] sel_row2,
    output reg  [ 3:0] sel_ram,
    output reg         sel_conflict
);

  localparam integer LANE = 16;
  localparam [1:0] SRC_LIT = 2'd0;
  localparam [1:0] SRC_F1 = 2'd1;
  localparam [1:0] SRC_F2 = 2'd2;

  // remainder of x by d for d from 1 to 15, by binary long division
  function [3:0] lzd_mod;
    input [3:0] x;
    input [3:0] d;
    reg [7:0] r;
    begin
      r = {4'd0, x};
      if (r >= {1'b0, d, 3'd0}) r = r - {1'b0, d, 3'd0};
      if (r >= {2'd0, d, 2'd0}) r = r - {2'd0, d, 2'd0};
      if (r >= {3'd0, d, 1'd0}) r = r - {3'd0, d, 1'd0};
      if (r >= {4'd0, d}) r = r - {4'd0, d};
      lzd_mod = r[3:0];
    end
  endfunction

  reg  b1_valid;
  wire b1_load = !b1_valid || !sel_valid || sel_ready;
  wire b2_load = !sel_valid || sel_ready;

  assign pass_ready = b1_load;

  // piece membership, literal counts and pattern phases
  reg     [12:0] b1_lane;
  reg     [ 3:0] b1_js;
  reg     [ 4:0] b1_je;
  reg     [16:0] b1_lit;
  reg     [ 4:0] b1_nlit;
  reg            b1_end;
  reg     [ 2:0] b1_err;
  reg     [15:0] b1_in;
  reg     [15:0] b1_m1;
  reg     [15:0] b1_m2;
  reg     [79:0] b1_li;
  reg     [63:0] b1_k1;
  reg     [63:0] b1_k2;
  reg     [15:0] b1_self1;
  reg     [15:0] b1_self2;
  reg     [63:0] b1_u1;
  reg     [63:0] b1_u2;
  reg     [16:0] b1_s1;
  reg     [16:0] b1_s2;

  wire    [16:0] a_base = {pass_lane, 4'd0};
  wire           a_near1 = (pass_m1off < 16'd16);
  wire           a_near2 = (pass_m2off < 16'd16);

  reg     [15:0] a_in;
  reg     [15:0] a_m1;
  reg     [15:0] a_m2;
  reg     [79:0] a_li;
  reg     [63:0] a_k1;
  reg     [63:0] a_k2;
  reg     [15:0] a_self1;
  reg     [15:0] a_self2;
  reg     [63:0] a_u1;
  reg     [63:0] a_u2;

  integer        lane;
  reg     [ 4:0] a_pos;
  reg     [ 4:0] a_d1;
  reg     [ 4:0] a_d2;
  reg     [ 4:0] a_before1;
  reg     [ 4:0] a_before2;
  reg     [ 3:0] a_ph1;
  reg     [ 3:0] a_ph2;
  reg     [ 5:0] a_ref1;
  reg     [ 5:0] a_ref2;

  always @(*) begin
    a_in    = 16'd0;
    a_m1    = 16'd0;
    a_m2    = 16'd0;
    a_li    = 80'd0;
    a_k1    = 64'd0;
    a_k2    = 64'd0;
    a_self1 = 16'd0;
    a_self2 = 16'd0;
    a_u1    = 64'd0;
    a_u2    = 64'd0;
    for (lane = 0; lane < LANE; lane = lane + 1) begin
      a_pos = lane[4:0];
      a_d1 = a_pos - {1'b0, pass_m1j};
      a_d2 = a_pos - {1'b0, pass_m2j};
      a_in[lane] = (a_pos >= {1'b0, pass_js}) && (a_pos < pass_je);
      a_m1[lane] = pass_m1v && (a_pos >= {1'b0, pass_m1j}) && (a_d1 < pass_m1c);
      a_m2[lane] = pass_m2v && (a_pos >= {1'b0, pass_m2j}) && (a_d2 < pass_m2c);
      a_before1 = !pass_m1v || (a_pos <= {1'b0, pass_m1j}) ? 5'd0 :
          (a_d1 > pass_m1c) ? pass_m1c : a_d1;
      a_before2 = !pass_m2v || (a_pos <= {1'b0, pass_m2j}) ? 5'd0 :
          (a_d2 > pass_m2c) ? pass_m2c : a_d2;
      a_li[lane*5+:5] = a_pos - {1'b0, pass_js} - a_before1 - a_before2;
      a_ph1 = a_near1 ? lzd_mod(a_d1[3:0], pass_m1off[3:0]) : a_d1[3:0];
      a_ph2 = a_near2 ? lzd_mod(a_d2[3:0], pass_m2off[3:0]) : a_d2[3:0];
      a_k1[lane*4+:4] = a_ph1;
      a_k2[lane*4+:4] = a_ph2;
      a_ref1 = {2'd0, pass_m1j} + {2'd0, a_ph1} - {1'b0, pass_m1off[4:0]};
      a_ref2 = {2'd0, pass_m2j} + {2'd0, a_ph2} - {1'b0, pass_m2off[4:0]};
      a_self1[lane] = a_near1 && !a_ref1[5] && (a_ref1[4:0] >= {1'b0, pass_js});
      a_self2[lane] = a_near2 && !a_ref2[5] && (a_ref2[4:0] >= {1'b0, pass_js});
      a_u1[lane*4+:4] = a_ref1[3:0];
      a_u2[lane*4+:4] = a_ref2[3:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b1_valid <= 1'b0;
    end else if (start) begin
      b1_valid <= 1'b0;
    end else if (b1_load) begin
      b1_valid <= pass_valid;
    end
  end

  always @(posedge clk) begin
    if (b1_load) begin
      b1_lane  <= pass_lane;
      b1_js    <= pass_js;
      b1_je    <= pass_je;
      b1_lit   <= pass_lit;
      b1_nlit  <= pass_nlit;
      b1_end   <= pass_end;
      b1_err   <= pass_err;
      b1_in    <= a_in;
      b1_m1    <= a_m1;
      b1_m2    <= a_m2;
      b1_li    <= a_li;
      b1_k1    <= a_k1;
      b1_k2    <= a_k2;
      b1_self1 <= a_self1;
      b1_self2 <= a_self2;
      b1_u1    <= a_u1;
      b1_u2    <= a_u2;
      b1_s1    <= a_base + {13'd0, pass_m1j} - {1'b0, pass_m1off};
      b1_s2    <= a_base + {13'd0, pass_m2j} - {1'b0, pass_m2off};
    end
  end

  // final source of every byte, fetch rows and macro conflicts
  reg     [31:0] c_src;
  reg     [95:0] c_idx;
  reg     [ 1:0] c_m1_src [0:LANE-1];
  reg     [ 5:0] c_m1_idx [0:LANE-1];
  reg     [ 5:0] c_lit_idx[0:LANE-1];
  reg            c_f1;
  reg            c_f2;

  integer        pos;
  reg     [ 3:0] c_u;

  always @(*) begin
    c_u   = 4'd0;
    c_src = 32'd0;
    c_idx = 96'd0;
    c_f1  = 1'b0;
    c_f2  = 1'b0;
    for (pos = 0; pos < LANE; pos = pos + 1) begin
      c_lit_idx[pos] = {1'b0, b1_lit[4:0]} + {1'b0, b1_li[pos*5+:5]};
    end
    for (pos = 0; pos < LANE; pos = pos + 1) begin
      c_m1_src[pos] = SRC_F1;
      c_m1_idx[pos] = {1'b0, b1_s1[4:0]} + {2'd0, b1_k1[pos*4+:4]};
      if (b1_self1[pos]) begin
        c_u = b1_u1[pos*4+:4];
        c_m1_src[pos] = SRC_LIT;
        c_m1_idx[pos] = c_lit_idx[c_u];
      end
    end
    for (pos = 0; pos < LANE; pos = pos + 1) begin
      if (b1_m2[pos]) begin
        c_src[pos*2+:2] = SRC_F2;
        c_idx[pos*6+:6] = {1'b0, b1_s2[4:0]} + {2'd0, b1_k2[pos*4+:4]};
        if (b1_self2[pos]) begin
          c_u = b1_u2[pos*4+:4];
          if (b1_m1[c_u]) begin
            c_src[pos*2+:2] = c_m1_src[c_u];
            c_idx[pos*6+:6] = c_m1_idx[c_u];
          end else begin
            c_src[pos*2+:2] = SRC_LIT;
            c_idx[pos*6+:6] = c_lit_idx[c_u];
          end
        end
      end else if (b1_m1[pos]) begin
        c_src[pos*2+:2] = c_m1_src[pos];
        c_idx[pos*6+:6] = c_m1_idx[pos];
      end else begin
        c_src[pos*2+:2] = SRC_LIT;
        c_idx[pos*6+:6] = c_lit_idx[pos];
      end
      if (b1_in[pos] && c_src[pos*2+:2] == SRC_F1) begin
        c_f1 = 1'b1;
      end
      if (b1_in[pos] && c_src[pos*2+:2] == SRC_F2) begin
        c_f2 = 1'b1;
      end
    end
  end

  wire [11:0] c_row = b1_lane[12:1];
  wire [11:0] c_row1a = b1_s1[16:5];
  wire [11:0] c_row1b = c_row1a + 12'd1;
  wire [11:0] c_row2a = b1_s2[16:5];
  wire [11:0] c_row2b = c_row2a + 12'd1;
  wire c_ram1a = c_f1 && (c_row1a + 12'd3 < c_row);
  wire c_ram1b = c_f1 && (b1_s1[4:0] > 5'd16) && (c_row1b + 12'd3 < c_row);
  wire c_ram2a = c_f2 && (c_row2a + 12'd3 < c_row);
  wire c_ram2b = c_f2 && (b1_s2[4:0] > 5'd16) && (c_row2b + 12'd3 < c_row);

  // two rows of one macro at different addresses cannot be read in one cycle
  wire c_clash_aa = c_ram1a && c_ram2a && (c_row1a[2:0] == c_row2a[2:0]) && (c_row1a != c_row2a);
  wire c_clash_ab = c_ram1a && c_ram2b && (c_row1a[2:0] == c_row2b[2:0]) && (c_row1a != c_row2b);
  wire c_clash_ba = c_ram1b && c_ram2a && (c_row1b[2:0] == c_row2a[2:0]) && (c_row1b != c_row2a);
  wire c_clash_bb = c_ram1b && c_ram2b && (c_row1b[2:0] == c_row2b[2:0]) && (c_row1b != c_row2b);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid <= 1'b0;
    end else if (start) begin
      sel_valid <= 1'b0;
    end else if (b2_load) begin
      sel_valid <= b1_valid;
    end
  end

  always @(posedge clk) begin
    if (b2_load) begin
      sel_lane     <= b1_lane;
      sel_js       <= b1_js;
      sel_je       <= b1_je;
      sel_lit      <= b1_lit;
      sel_nlit     <= b1_nlit;
      sel_end      <= b1_end;
      sel_err      <= b1_err;
      sel_src      <= c_src;
      sel_idx      <= c_idx;
      sel_row1     <= c_row1a[10:0];
      sel_row2     <= c_row2a[10:0];
      sel_ram      <= {c_ram2b, c_ram2a, c_ram1b, c_ram1a};
      sel_conflict <= c_clash_aa || c_clash_ab || c_clash_ba || c_clash_bb;
    end
  end

endmodule
