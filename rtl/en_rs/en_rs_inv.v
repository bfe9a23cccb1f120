module en_rs_inv (
    input clk,
    input rst_n,

    input         in_valid,
    input [127:0] in_mat,

    output reg         out_valid,
    output     [127:0] out_inv,
    output reg         out_singular
);

  localparam integer N = 4;
  localparam integer COLS = 2 * N;
  localparam integer ROW_W = 8 * COLS;
  localparam integer AUG_W = N * ROW_W;
  localparam [1:0] COL_LAST = 2'd3;

  // phases of one pivot column
  localparam [1:0] PH_IDLE = 2'd0;
  localparam [1:0] PH_PIVOT = 2'd1;
  localparam [1:0] PH_SCALE = 2'd2;
  localparam [1:0] PH_ELIM = 2'd3;

  genvar gi, gj;

  reg  [      1:0] inv_phase;
  reg  [      1:0] inv_col;
  reg  [AUG_W-1:0] inv_aug;
  reg  [      7:0] inv_pivot;

  // augmented matrix [m | i], pivoted on column 0 in the cycle it arrives
  wire [AUG_W-1:0] load_aug;

  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_load_row
      for (gj = 0; gj < COLS; gj = gj + 1) begin : g_load_col
        if (gj < N) begin : g_left
          assign load_aug[8*(COLS*gi+gj)+:8] = in_mat[8*(N*gi+gj)+:8];
        end else begin : g_right
          assign load_aug[8*(COLS*gi+gj)+:8] = gj - N == gi ? 8'd1 : 8'd0;
        end
      end
    end
  endgenerate

  wire [AUG_W-1:0] pivot_aug = in_valid ? load_aug : inv_aug;
  wire [      1:0] pivot_col = in_valid ? 2'd0 : inv_col;

  // pivot search on and below the diagonal, lowest row first
  wire [    N-1:0] search_rows = {N{1'b1}} << pivot_col;
  wire [    N-1:0] nonzero;
  reg  [      1:0] pivot_row;
  reg              pivot_found;
  integer          i;

  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_nz
      wire [ROW_W-1:0] data = pivot_aug[ROW_W*gi+:ROW_W];
      assign nonzero[gi] = search_rows[gi] && data[8*pivot_col+:8] != 8'd0;
    end
  endgenerate

  always @(*) begin
    pivot_row   = pivot_col;
    pivot_found = 1'b0;
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (nonzero[i]) begin
        pivot_row   = i[1:0];
        pivot_found = 1'b1;
      end
    end
  end

  wire [ROW_W-1:0] pivot_data = pivot_aug[ROW_W*pivot_row+:ROW_W];
  wire [ROW_W-1:0] diag_data = pivot_aug[ROW_W*pivot_col+:ROW_W];
  wire [      7:0] pivot_inv;

  en_rs_ginv u_ginv (
      .a(pivot_data[8*pivot_col+:8]),
      .y(pivot_inv)
  );

  // swap the pivot row onto the diagonal
  wire [AUG_W-1:0] swapped;

  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_swap
      wire [1:0] row = gi;
      assign swapped[ROW_W*gi+:ROW_W] = row == pivot_col ? pivot_data :
          row == pivot_row ? diag_data : pivot_aug[ROW_W*gi+:ROW_W];
    end
  endgenerate

  // one multiplier array serves both the scaling of the pivot row and the elimination
  wire [ROW_W-1:0] diag_row = inv_aug[ROW_W*inv_col+:ROW_W];
  wire [AUG_W-1:0] updated;

  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_row
      wire [      1:0] row = gi;
      wire [ROW_W-1:0] old = inv_aug[ROW_W*gi+:ROW_W];
      wire [      7:0] factor = inv_phase == PH_SCALE ? inv_pivot : old[8*inv_col+:8];
      wire [ROW_W-1:0] product;
      for (gj = 0; gj < COLS; gj = gj + 1) begin : g_col
        en_gf_mul u_mul (
            .a(factor),
            .b(diag_row[8*gj+:8]),
            .p(product[8*gj+:8])
        );
      end
      assign updated[ROW_W*gi+:ROW_W] = inv_phase == PH_SCALE ?
          (row == inv_col ? product : old) : (row == inv_col ? old : old ^ product);
    end
  endgenerate

  // column sequence
  wire last_col = inv_col == COL_LAST;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_phase    <= PH_IDLE;
      inv_col      <= 2'd0;
      out_valid    <= 1'b0;
      out_singular <= 1'b0;
    end else begin
      out_valid <= inv_phase == PH_ELIM && last_col;
      if (in_valid) begin
        inv_phase    <= PH_SCALE;
        inv_col      <= 2'd0;
        out_singular <= !pivot_found;
      end else begin
        case (inv_phase)
          PH_PIVOT: begin
            inv_phase    <= PH_SCALE;
            out_singular <= out_singular || !pivot_found;
          end
          PH_SCALE: begin
            inv_phase <= PH_ELIM;
          end
          PH_ELIM: begin
            inv_phase <= last_col ? PH_IDLE : PH_PIVOT;
            inv_col   <= inv_col + 2'd1;
          end
          default: begin
            inv_phase <= PH_IDLE;
          end
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (in_valid || inv_phase == PH_PIVOT) begin
      inv_aug   <= swapped;
      inv_pivot <= pivot_inv;
    end else if (inv_phase == PH_SCALE || inv_phase == PH_ELIM) begin
      inv_aug <= updated;
    end
  end

  // right half holds the inverse
  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_out_row
      for (gj = 0; gj < N; gj = gj + 1) begin : g_out_col
        assign out_inv[8*(N*gi+gj)+:8] = inv_aug[8*(COLS*gi+N+gj)+:8];
      end
    end
  endgenerate

endmodule
