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
  integer             i;

  reg     [      1:0] inv_phase;
  reg     [      1:0] inv_col;
  reg     [AUG_W-1:0] inv_aug;
  reg     [ROW_W-1:0] inv_prow;
  reg     [  8*N-1:0] inv_factor;
  reg     [      7:0] inv_pivot;

  // column 0 pivot, searched a cycle ahead
  // The search of column 0 runs on every cycle and its registered result is taken with in_valid,
  // which keeps the search off the path from in_valid. Column 0 of in_mat must therefore be
  // stable in the cycle before in_valid, which the gather order of the setup gives.
  wire    [    N-1:0] first_nonzero;
  reg     [      1:0] first_row;
  reg                 first_found;
  reg     [      1:0] load_row;
  reg                 load_found;
  reg     [      7:0] load_pivot;
  wire    [      7:0] first_inv;

  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_first_nz
      assign first_nonzero[gi] = in_mat[8*N*gi+:8] != 8'd0;
    end
  endgenerate

  always @(*) begin
    first_row   = 2'd0;
    first_found = 1'b0;
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (first_nonzero[i]) begin
        first_row   = i[1:0];
        first_found = 1'b1;
      end
    end
  end

  en_rs_ginv u_first_ginv (
      .a(in_mat[8*N*first_row+:8]),
      .y(first_inv)
  );

  always @(posedge clk) begin
    load_row   <= first_row;
    load_found <= first_found;
    load_pivot <= first_inv;
  end

  // augmented matrix [m | i] with the column 0 pivot row on top
  wire [AUG_W-1:0] load_aug;
  wire [AUG_W-1:0] load_swapped;

  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_load_row
      wire [1:0] row = gi;
      for (gj = 0; gj < COLS; gj = gj + 1) begin : g_load_col
        if (gj < N) begin : g_left
          assign load_aug[8*(COLS*gi+gj)+:8] = in_mat[8*(N*gi+gj)+:8];
        end else begin : g_right
          assign load_aug[8*(COLS*gi+gj)+:8] = gj - N == gi ? 8'd1 : 8'd0;
        end
      end
      assign load_swapped[ROW_W*gi+:ROW_W] = row == 2'd0 ? load_aug[ROW_W*load_row+:ROW_W] :
          row == load_row ? load_aug[0+:ROW_W] : load_aug[ROW_W*gi+:ROW_W];
    end
  endgenerate

  // pivot search of the later columns, on and below the diagonal, lowest row first
  // the elimination of the previous column leaves this column in col_bytes
  wire [  N-1:0] search_rows = {N{1'b1}} << inv_col;
  wire [  N-1:0] nonzero;
  reg  [8*N-1:0] col_bytes;
  reg  [    1:0] pivot_row;
  reg            pivot_found;

  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_nz
      assign nonzero[gi] = search_rows[gi] && col_bytes[8*gi+:8] != 8'd0;
    end
  endgenerate

  always @(*) begin
    pivot_row   = inv_col;
    pivot_found = 1'b0;
    for (i = N - 1; i >= 0; i = i - 1) begin
      if (nonzero[i]) begin
        pivot_row   = i[1:0];
        pivot_found = 1'b1;
      end
    end
  end

  wire [ROW_W-1:0] pivot_data = inv_aug[ROW_W*pivot_row+:ROW_W];
  wire [ROW_W-1:0] diag_data = inv_aug[ROW_W*inv_col+:ROW_W];
  wire [      7:0] pivot_inv;

  en_rs_ginv u_ginv (
      .a(col_bytes[8*pivot_row+:8]),
      .y(pivot_inv)
  );

  wire [AUG_W-1:0] swapped;

  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_swap
      wire [1:0] row = gi;
      assign swapped[ROW_W*gi+:ROW_W] = row == inv_col ? pivot_data :
          row == pivot_row ? diag_data : inv_aug[ROW_W*gi+:ROW_W];
    end
  endgenerate

  // factors of the elimination, the pivot column after the swap
  wire [AUG_W-1:0] next_aug = in_valid ? load_swapped : swapped;
  wire [ROW_W-1:0] next_prow = in_valid ? load_swapped[0+:ROW_W] : pivot_data;
  wire [  8*N-1:0] next_factor;

  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_factor
      wire [1:0] row = gi;
      wire [7:0] load_factor = row == 2'd0 ? in_mat[8*N*load_row+:8] :
          row == load_row ? in_mat[7:0] : in_mat[8*N*gi+:8];
      wire [7:0] loop_factor = row == inv_col ? col_bytes[8*pivot_row+:8] :
          row == pivot_row ? col_bytes[8*inv_col+:8] : col_bytes[8*gi+:8];
      assign next_factor[8*gi+:8] = in_valid ? load_factor : loop_factor;
    end
  endgenerate

  // one multiplier array scales the pivot row and then eliminates with it
  wire [AUG_W-1:0] product;
  wire [AUG_W-1:0] updated;
  wire [  8*N-1:0] next_bytes;
  wire [      1:0] next_col = inv_col + 2'd1;

  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_row
      wire [1:0] row = gi;
      wire [7:0] factor = inv_phase == PH_SCALE ? inv_pivot : inv_factor[8*gi+:8];
      for (gj = 0; gj < COLS; gj = gj + 1) begin : g_col
        en_gf_mul u_mul (
            .a(factor),
            .b(inv_prow[8*gj+:8]),
            .p(product[ROW_W*gi+8*gj+:8])
        );
      end
      assign updated[ROW_W*gi+:ROW_W] = row == inv_col ? inv_prow :
          inv_aug[ROW_W*gi+:ROW_W] ^ product[ROW_W*gi+:ROW_W];
      wire [ROW_W-1:0] row_data = updated[ROW_W*gi+:ROW_W];
      assign next_bytes[8*gi+:8] = row_data[8*next_col+:8];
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
        out_singular <= !load_found;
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
            inv_col   <= next_col;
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
      inv_aug    <= next_aug;
      inv_prow   <= next_prow;
      inv_factor <= next_factor;
      inv_pivot  <= in_valid ? load_pivot : pivot_inv;
    end else if (inv_phase == PH_SCALE) begin
      inv_prow <= product[0+:ROW_W];
    end else if (inv_phase == PH_ELIM) begin
      inv_aug   <= updated;
      col_bytes <= next_bytes;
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
