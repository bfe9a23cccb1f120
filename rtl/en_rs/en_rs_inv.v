module en_rs_inv (
    input clk,
    input rst_n,

    input         in_valid,
    input [127:0] in_mat,

    output         out_valid,
    output [127:0] out_inv,
    output         out_singular
);

  localparam integer N = 4;
  localparam integer COLS = 2 * N;
  localparam integer AUG_W = 8 * N * COLS;

  genvar gs, gi, gj;

  wire [      N:0] step_valid;
  wire [AUG_W-1:0] step_aug      [0:N];
  wire [      N:0] step_singular;

  // augmented matrix [m | i]
  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_load_row
      for (gj = 0; gj < COLS; gj = gj + 1) begin : g_load_col
        if (gj < N) begin : g_left
          assign step_aug[0][8*(COLS*gi+gj)+:8] = in_mat[8*(N*gi+gj)+:8];
        end else begin : g_right
          assign step_aug[0][8*(COLS*gi+gj)+:8] = gj - N == gi ? 8'd1 : 8'd0;
        end
      end
    end
  endgenerate

  assign step_valid[0]    = in_valid;
  assign step_singular[0] = 1'b0;

  // one pivot column per step, three register stages each
  generate
    for (gs = 0; gs < N; gs = gs + 1) begin : g_step

      // pivot search below the diagonal
      wire    [N-1:0] nonzero;
      reg     [  1:0] pivot_row;
      reg             pivot_found;
      integer         i;

      for (gi = 0; gi < N; gi = gi + 1) begin : g_nz
        assign nonzero[gi] = gi >= gs && step_aug[gs][8*(COLS*gi+gs)+:8] != 8'd0;
      end

      always @(*) begin
        pivot_row   = gs[1:0];
        pivot_found = 1'b0;
        for (i = N - 1; i >= 0; i = i - 1) begin
          if (nonzero[i]) begin
            pivot_row   = i[1:0];
            pivot_found = 1'b1;
          end
        end
      end

      wire [8*COLS-1:0] pivot_data = step_aug[gs][8*COLS*pivot_row+:8*COLS];
      wire [       7:0] pivot_inv;

      en_rs_ginv u_ginv (
          .a(pivot_data[8*gs+:8]),
          .y(pivot_inv)
      );

      // swap the pivot row into place
      wire [AUG_W-1:0] swapped;

      for (gi = 0; gi < N; gi = gi + 1) begin : g_swap
        if (gi == gs) begin : g_pivot
          assign swapped[8*COLS*gi+:8*COLS] = pivot_data;
        end else begin : g_other
          assign swapped[8*COLS*gi+:8*COLS] = pivot_row == gi ?
              step_aug[gs][8*COLS*gs+:8*COLS] : step_aug[gs][8*COLS*gi+:8*COLS];
        end
      end

      reg             valid_s1;
      reg [AUG_W-1:0] aug_s1;
      reg [      7:0] inv_s1;
      reg             singular_s1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_s1 <= 1'b0;
        end else begin
          valid_s1 <= step_valid[gs];
        end
      end

      always @(posedge clk) begin
        if (step_valid[gs]) begin
          aug_s1      <= swapped;
          inv_s1      <= pivot_inv;
          singular_s1 <= step_singular[gs] || !pivot_found;
        end
      end

      // scale the pivot row
      wire [8*COLS-1:0] scaled;

      for (gj = 0; gj < COLS; gj = gj + 1) begin : g_scale
        en_gf_mul u_mul (
            .a(inv_s1),
            .b(aug_s1[8*(COLS*gs+gj)+:8]),
            .p(scaled[8*gj+:8])
        );
      end

      reg             valid_s2;
      reg [AUG_W-1:0] aug_s2;
      reg             singular_s2;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_s2 <= 1'b0;
        end else begin
          valid_s2 <= valid_s1;
        end
      end

      always @(posedge clk) begin
        if (valid_s1) begin
          aug_s2                    <= aug_s1;
          aug_s2[8*COLS*gs+:8*COLS] <= scaled;
          singular_s2               <= singular_s1;
        end
      end

      // clear the pivot column in the other rows
      wire [AUG_W-1:0] reduced;

      for (gi = 0; gi < N; gi = gi + 1) begin : g_row
        for (gj = 0; gj < COLS; gj = gj + 1) begin : g_col
          if (gi == gs) begin : g_pivot
            assign reduced[8*(COLS*gi+gj)+:8] = aug_s2[8*(COLS*gi+gj)+:8];
          end else begin : g_other
            wire [7:0] product;
            en_gf_mul u_mul (
                .a(aug_s2[8*(COLS*gi+gs)+:8]),
                .b(aug_s2[8*(COLS*gs+gj)+:8]),
                .p(product)
            );
            assign reduced[8*(COLS*gi+gj)+:8] = aug_s2[8*(COLS*gi+gj)+:8] ^ product;
          end
        end
      end

      reg             valid_s3;
      reg [AUG_W-1:0] aug_s3;
      reg             singular_s3;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_s3 <= 1'b0;
        end else begin
          valid_s3 <= valid_s2;
        end
      end

      always @(posedge clk) begin
        if (valid_s2) begin
          aug_s3      <= reduced;
          singular_s3 <= singular_s2;
        end
      end

      assign step_valid[gs+1]    = valid_s3;
      assign step_aug[gs+1]      = aug_s3;
      assign step_singular[gs+1] = singular_s3;
    end
  endgenerate

  // right half holds the inverse
  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_out_row
      for (gj = 0; gj < N; gj = gj + 1) begin : g_out_col
        assign out_inv[8*(N*gi+gj)+:8] = step_aug[N][8*(COLS*gi+N+gj)+:8];
      end
    end
  endgenerate

  assign out_valid    = step_valid[N];
  assign out_singular = step_singular[N];

endmodule
