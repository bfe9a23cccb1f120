module en_lzc_hist (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         lzc_start,
    input  wire         lzc_stall,
    output wire         lzc_buf_stall,
    output wire         lzc_hist_empty,
    input  wire         lzc_wr_valid,
    input  wire [  1:0] lzc_wr_lane,
    input  wire         lzc_wr_last,
    input  wire [ 63:0] lzc_wr_data,
    input  wire         lzc_hold_valid,
    input  wire [ 11:0] lzc_hold_row,
    input  wire         lzc_rd_valid_s5,
    input  wire [ 10:0] lzc_rd_row_s5,
    input  wire         lzc_rd_two_s5,
    output wire [511:0] lzc_rd_data_s6,
    input  wire         lzc_copy_req,
    input  wire [ 10:0] lzc_copy_row,
    input  wire         lzc_copy_two,
    output wire         lzc_copy_grant,
    output wire [511:0] lzc_copy_data,
    input  wire         lzc_raw_req,
    input  wire [ 10:0] lzc_raw_row,
    input  wire         lzc_raw_old,
    output wire         lzc_raw_grant,
    output wire [255:0] lzc_raw_data
);

  localparam integer MACROS = 8;
  localparam integer ROW_W = 11;
  localparam integer ROW_BITS = 256;
  localparam integer SLOTS = 2;

  integer s;

  // write buffer, one filling row and two pending rows
  reg [ROW_W:0] hist_fill_row;
  reg [ROW_BITS-1:0] hist_fill_data;
  reg hist_fill_full;
  reg [SLOTS-1:0] hist_pend_valid;
  reg [ROW_W-1:0] hist_pend_row[0:SLOTS-1];
  reg [ROW_BITS-1:0] hist_pend_data[0:SLOTS-1];

  wire hist_wr_take = lzc_wr_valid && !lzc_stall;
  wire [ROW_BITS-1:0] hist_fill_merged;
  wire hist_row_done = hist_wr_take && ((lzc_wr_lane == 2'd3) || lzc_wr_last);
  wire hist_slot_free = !hist_pend_valid[0] || !hist_pend_valid[1];
  wire hist_slot_pick = hist_pend_valid[0];

  wire [ROW_BITS-1:0] hist_fill_fresh;

  genvar lane;
  generate
    for (lane = 0; lane < 4; lane = lane + 1) begin : g_lane
      wire hist_lane_hit = hist_wr_take && (lzc_wr_lane == lane);
      assign hist_fill_merged[lane*64+:64] = hist_lane_hit ? lzc_wr_data :
          hist_fill_data[lane*64+:64];
      assign hist_fill_fresh[lane*64+:64] = hist_lane_hit ? lzc_wr_data : 64'd0;
    end
  endgenerate

  assign lzc_buf_stall  = hist_fill_full && !hist_slot_free;
  assign lzc_hist_empty = !hist_fill_full && (hist_pend_valid == {SLOTS{1'b0}});

  // rows read this cycle
  wire [ROW_W-1:0] hist_rd_row0 = lzc_rd_row_s5;
  wire [ROW_W-1:0] hist_rd_row1 = lzc_rd_row_s5 + 1'b1;
  wire hist_rd_issue = lzc_rd_valid_s5 && !lzc_stall;
  wire [ROW_W-1:0] hist_copy_row1 = lzc_copy_row + 1'b1;

  // forwarding from the buffer
  function automatic [ROW_BITS:0] hist_lookup;
    input [ROW_W-1:0] row;
    input [ROW_W:0] fill_row;
    input [ROW_BITS-1:0] fill_data;
    input [SLOTS-1:0] pend_valid;
    input [ROW_W-1:0] pend_row0;
    input [ROW_BITS-1:0] pend_data0;
    input [ROW_W-1:0] pend_row1;
    input [ROW_BITS-1:0] pend_data1;
    begin
      if ({1'b0, row} == fill_row) begin
        hist_lookup = {1'b1, fill_data};
      end else if (pend_valid[0] && (row == pend_row0)) begin
        hist_lookup = {1'b1, pend_data0};
      end else if (pend_valid[1] && (row == pend_row1)) begin
        hist_lookup = {1'b1, pend_data1};
      end else begin
        hist_lookup = {1'b0, {ROW_BITS{1'b0}}};
      end
    end
  endfunction

  wire [ROW_BITS:0] hist_rd_fwd0 = hist_lookup(
      hist_rd_row0,
      hist_fill_row,
      hist_fill_data,
      hist_pend_valid,
      hist_pend_row[0],
      hist_pend_data[0],
      hist_pend_row[1],
      hist_pend_data[1]
  );
  wire [ROW_BITS:0] hist_rd_fwd1 = hist_lookup(
      hist_rd_row1,
      hist_fill_row,
      hist_fill_data,
      hist_pend_valid,
      hist_pend_row[0],
      hist_pend_data[0],
      hist_pend_row[1],
      hist_pend_data[1]
  );
  wire [ROW_BITS:0] hist_copy_fwd0 = hist_lookup(
      lzc_copy_row,
      hist_fill_row,
      hist_fill_data,
      hist_pend_valid,
      hist_pend_row[0],
      hist_pend_data[0],
      hist_pend_row[1],
      hist_pend_data[1]
  );
  wire [ROW_BITS:0] hist_copy_fwd1 = hist_lookup(
      hist_copy_row1,
      hist_fill_row,
      hist_fill_data,
      hist_pend_valid,
      hist_pend_row[0],
      hist_pend_data[0],
      hist_pend_row[1],
      hist_pend_data[1]
  );
  wire [ROW_BITS:0] hist_raw_fwd = hist_lookup(
      lzc_raw_row,
      hist_fill_row,
      hist_fill_data,
      hist_pend_valid,
      hist_pend_row[0],
      hist_pend_data[0],
      hist_pend_row[1],
      hist_pend_data[1]
  );

  reg [MACROS-1:0] hist_rd_use;
  reg [MACROS-1:0] hist_wr_use;
  reg [SLOTS-1:0] hist_pend_write;
  reg [SLOTS-1:0] hist_pend_held;

  // rows of the data that s6 holds in the next cycle, which a window reads again from there
  // a window reads 8 bytes further on than the one before, so a match at one offset reads each
  // row once, and the macros stay free for the encoder's copy reads
  // the filling row is not read again, because later windows may need bytes written since
  reg              hist_rd_fresh_s6;
  reg  [ROW_W-1:0] hist_rd_row0_s6;
  reg  [ROW_W-1:0] hist_rd_row1_s6;
  reg              hist_rd_ok0_s6;
  reg              hist_rd_ok1_s6;
  reg  [ROW_W-1:0] hist_hold_row0;
  reg  [ROW_W-1:0] hist_hold_row1;
  reg              hist_hold_ok0;
  reg              hist_hold_ok1;
  wire [ROW_W-1:0] hist_next_row0 = hist_rd_fresh_s6 ? hist_rd_row0_s6 : hist_hold_row0;
  wire [ROW_W-1:0] hist_next_row1 = hist_rd_fresh_s6 ? hist_rd_row1_s6 : hist_hold_row1;
  wire hist_next_ok0 = hist_rd_fresh_s6 ? hist_rd_ok0_s6 : hist_hold_ok0;
  wire hist_next_ok1 = hist_rd_fresh_s6 ? hist_rd_ok1_s6 : hist_hold_ok1;
  wire hist_again0_lo = hist_next_ok0 && (hist_rd_row0 == hist_next_row0);
  wire hist_again0_hi = hist_next_ok1 && (hist_rd_row0 == hist_next_row1);
  wire hist_again1_lo = hist_next_ok0 && (hist_rd_row1 == hist_next_row0);
  wire hist_again1_hi = hist_next_ok1 && (hist_rd_row1 == hist_next_row1);

  // rows found in the buffer or read again need no macro
  wire hist_rd_need0 = hist_rd_issue && !hist_rd_fwd0[ROW_BITS] && !hist_again0_lo &&
      !hist_again0_hi;
  wire hist_rd_need1 = hist_rd_issue && lzc_rd_two_s5 && !hist_rd_fwd1[ROW_BITS] &&
      !hist_again1_lo && !hist_again1_hi;
  wire hist_copy_hit0 = hist_copy_fwd0[ROW_BITS];
  wire hist_copy_hit1 = hist_copy_fwd1[ROW_BITS];
  wire hist_copy_need0 = !hist_copy_hit0;
  wire hist_copy_need1 = lzc_copy_two && !hist_copy_hit1;

  // the raw copy of an earlier block reads the macros only, because the buffer holds the new block
  wire hist_raw_hit = hist_raw_fwd[ROW_BITS] && !lzc_raw_old;
  wire hist_raw_need = !hist_raw_hit;

  always @(*) begin
    hist_rd_use = {MACROS{1'b0}};
    if (hist_rd_need0) begin
      hist_rd_use[hist_rd_row0[2:0]] = 1'b1;
    end
    if (hist_rd_need1) begin
      hist_rd_use[hist_rd_row1[2:0]] = 1'b1;
    end

    // a macro takes one write per cycle, so a second pending row of the same macro waits
    hist_wr_use = {MACROS{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      hist_pend_held[s] = lzc_hold_valid && ({1'b0, hist_pend_row[s]} >= lzc_hold_row);
      hist_pend_write[s] = hist_pend_valid[s] && !hist_pend_held[s] &&
          !hist_rd_use[hist_pend_row[s][2:0]] && !hist_wr_use[hist_pend_row[s][2:0]];
      if (hist_pend_write[s]) begin
        hist_wr_use[hist_pend_row[s][2:0]] = 1'b1;
      end
    end
  end

  wire [MACROS-1:0] hist_busy = hist_rd_use | hist_wr_use;

  // a copy row that the window reads in the same cycle shares that read
  wire hist_copy_share0 = (hist_rd_need0 && (lzc_copy_row == hist_rd_row0)) ||
      (hist_rd_need1 && (lzc_copy_row == hist_rd_row1));
  wire hist_copy_share1 = (hist_rd_need0 && (hist_copy_row1 == hist_rd_row0)) ||
      (hist_rd_need1 && (hist_copy_row1 == hist_rd_row1));
  wire hist_raw_share = !lzc_raw_old && ((hist_rd_need0 && (lzc_raw_row == hist_rd_row0)) ||
      (hist_rd_need1 && (lzc_raw_row == hist_rd_row1)));
  wire hist_copy_ok0 = !hist_copy_need0 || hist_copy_share0 || !hist_busy[lzc_copy_row[2:0]];
  wire hist_copy_ok1 = !hist_copy_need1 || hist_copy_share1 || !hist_busy[hist_copy_row1[2:0]];
  wire hist_copy_go = lzc_copy_req && hist_copy_ok0 && hist_copy_ok1;
  wire hist_raw_ok = !hist_raw_need || hist_raw_share || !hist_busy[lzc_raw_row[2:0]];

  // the encoder and the raw copy each read in a cycle when their macros differ
  // a held row is written only once the raw copy passes it, so the raw copy goes first while the
  // buffer is full
  reg [MACROS-1:0] hist_copy_use;
  reg [MACROS-1:0] hist_raw_use;

  always @(*) begin
    hist_copy_use = {MACROS{1'b0}};
    if (hist_copy_need0 && !hist_copy_share0) begin
      hist_copy_use[lzc_copy_row[2:0]] = 1'b1;
    end
    if (hist_copy_need1 && !hist_copy_share1) begin
      hist_copy_use[hist_copy_row1[2:0]] = 1'b1;
    end
    hist_raw_use = {MACROS{1'b0}};
    if (hist_raw_need && !hist_raw_share) begin
      hist_raw_use[lzc_raw_row[2:0]] = 1'b1;
    end
  end

  wire hist_raw_first = lzc_buf_stall;
  wire hist_overlap = (hist_copy_use & hist_raw_use) != {MACROS{1'b0}};

  assign lzc_copy_grant = hist_copy_go &&
      !(hist_raw_first && lzc_raw_req && hist_raw_ok && hist_overlap);
  assign lzc_raw_grant = lzc_raw_req && hist_raw_ok && !(lzc_copy_grant && hist_overlap);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_fill_full  <= 1'b0;
      hist_pend_valid <= {SLOTS{1'b0}};
      hist_fill_row   <= {(ROW_W + 1) {1'b0}};
    end else if (lzc_start) begin
      hist_fill_full  <= 1'b0;
      hist_pend_valid <= {SLOTS{1'b0}};
      hist_fill_row   <= {(ROW_W + 1) {1'b0}};
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (hist_pend_write[s]) begin
          hist_pend_valid[s] <= 1'b0;
        end
      end
      if (hist_fill_full && hist_slot_free) begin
        hist_pend_valid[hist_slot_pick] <= 1'b1;
        hist_pend_row[hist_slot_pick]   <= hist_fill_row[ROW_W-1:0];
        hist_pend_data[hist_slot_pick]  <= hist_fill_data;
        hist_fill_full                  <= 1'b0;
        hist_fill_row                   <= hist_fill_row + 1'b1;
      end else if (hist_row_done && hist_slot_free) begin
        hist_pend_valid[hist_slot_pick] <= 1'b1;
        hist_pend_row[hist_slot_pick]   <= hist_fill_row[ROW_W-1:0];
        hist_pend_data[hist_slot_pick]  <= hist_fill_merged;
        hist_fill_row                   <= hist_fill_row + 1'b1;
      end else if (hist_row_done) begin
        hist_fill_full <= 1'b1;
      end
    end
  end

  // a row starts from zero, so the unused tail of a block's last row is defined
  always @(posedge clk) begin
    if (lzc_start || (hist_row_done && !hist_fill_full && hist_slot_free)) begin
      hist_fill_data <= {ROW_BITS{1'b0}};
    end else if (!hist_fill_full) begin
      hist_fill_data <= hist_fill_merged;
    end else if (hist_slot_free) begin
      hist_fill_data <= hist_fill_fresh;
    end
  end

  reg [2:0] hist_rd_macro0_s6;
  reg [2:0] hist_rd_macro1_s6;
  reg [ROW_BITS:0] hist_rd_fwd0_s6;
  reg [ROW_BITS:0] hist_rd_fwd1_s6;
  reg [1:0] hist_rd_again0_s6;
  reg [1:0] hist_rd_again1_s6;
  reg [2:0] hist_copy_macro0_s1;
  reg [2:0] hist_copy_macro1_s1;
  reg [ROW_BITS:0] hist_copy_fwd0_s1;
  reg [ROW_BITS:0] hist_copy_fwd1_s1;
  reg [2:0] hist_raw_macro_s1;
  reg [ROW_BITS:0] hist_raw_fwd_s1;

  always @(posedge clk) begin
    if (!lzc_stall) begin
      hist_rd_macro0_s6 <= hist_rd_row0[2:0];
      hist_rd_macro1_s6 <= hist_rd_row1[2:0];
      hist_rd_fwd0_s6   <= hist_rd_fwd0;
      hist_rd_fwd1_s6   <= hist_rd_fwd1;
      hist_rd_again0_s6 <= {hist_again0_hi, hist_again0_lo};
      hist_rd_again1_s6 <= {hist_again1_hi, hist_again1_lo};
      hist_rd_row0_s6   <= hist_rd_row0;
      hist_rd_row1_s6   <= hist_rd_row1;
      hist_rd_ok0_s6    <= ({1'b0, hist_rd_row0} != hist_fill_row);
      hist_rd_ok1_s6    <= lzc_rd_two_s5 && ({1'b0, hist_rd_row1} != hist_fill_row);
    end
    if (lzc_raw_grant) begin
      hist_raw_macro_s1 <= lzc_raw_row[2:0];
      hist_raw_fwd_s1   <= {hist_raw_hit, hist_raw_fwd[ROW_BITS-1:0]};
    end
    if (lzc_copy_grant) begin
      hist_copy_macro0_s1 <= lzc_copy_row[2:0];
      hist_copy_macro1_s1 <= hist_copy_row1[2:0];
      hist_copy_fwd0_s1   <= {hist_copy_hit0, hist_copy_fwd0[ROW_BITS-1:0]};
      hist_copy_fwd1_s1   <= {hist_copy_hit1, hist_copy_fwd1[ROW_BITS-1:0]};
    end
  end

  // macros, row r in macro r mod 8
  wire [ROW_BITS-1:0] hist_ram_rdata[0:MACROS-1];

  genvar mac;
  generate
    for (mac = 0; mac < MACROS; mac = mac + 1) begin : g_macro
      wire hist_rd0 = hist_rd_need0 && (hist_rd_row0[2:0] == mac);
      wire hist_rd1 = hist_rd_need1 && (hist_rd_row1[2:0] == mac);
      wire hist_copy0 = lzc_copy_grant && hist_copy_need0 && (lzc_copy_row[2:0] == mac);
      wire hist_copy1 = lzc_copy_grant && hist_copy_need1 && (hist_copy_row1[2:0] == mac);
      wire hist_raw = lzc_raw_grant && hist_raw_need && (lzc_raw_row[2:0] == mac);
      wire hist_w0 = hist_pend_write[0] && (hist_pend_row[0][2:0] == mac);
      wire hist_w1 = hist_pend_write[1] && (hist_pend_row[1][2:0] == mac);
      reg [7:0] hist_addr;
      wire [ROW_BITS-1:0] hist_macro_rdata;
      assign hist_ram_rdata[mac] = hist_macro_rdata;
      always @(*) begin
        if (hist_rd0) begin
          hist_addr = hist_rd_row0[10:3];
        end else if (hist_rd1) begin
          hist_addr = hist_rd_row1[10:3];
        end else if (hist_w0) begin
          hist_addr = hist_pend_row[0][10:3];
        end else if (hist_w1) begin
          hist_addr = hist_pend_row[1][10:3];
        end else if (hist_copy0) begin
          hist_addr = lzc_copy_row[10:3];
        end else if (hist_copy1) begin
          hist_addr = hist_copy_row1[10:3];
        end else begin
          hist_addr = lzc_raw_row[10:3];
        end
      end
      en_ram_sp #(
          .WIDTH(ROW_BITS),
          .DEPTH(256),
          .HOLD (0)
      ) u_ram (
          .clk(clk),
          .en(hist_rd0 || hist_rd1 || hist_w0 || hist_w1 || hist_copy0 || hist_copy1 || hist_raw),
          .we(!hist_rd0 && !hist_rd1 && (hist_w0 || hist_w1)),
          .addr(hist_addr),
          .wdata(hist_w0 ? hist_pend_data[0] : hist_pend_data[1]),
          .rdata(hist_macro_rdata)
      );
    end
  endgenerate

  // a stalled window keeps a copy of its read data, so the macros stay free for the encoder
  reg  [511:0] hist_rd_hold_s6;
  wire [511:0] hist_rd_live_s6;
  reg  [255:0] hist_rd_half0_s6;
  reg  [255:0] hist_rd_half1_s6;

  always @(*) begin
    if (hist_rd_again0_s6[0]) begin
      hist_rd_half0_s6 = hist_rd_hold_s6[255:0];
    end else if (hist_rd_again0_s6[1]) begin
      hist_rd_half0_s6 = hist_rd_hold_s6[511:256];
    end else if (hist_rd_fwd0_s6[ROW_BITS]) begin
      hist_rd_half0_s6 = hist_rd_fwd0_s6[ROW_BITS-1:0];
    end else begin
      hist_rd_half0_s6 = hist_ram_rdata[hist_rd_macro0_s6];
    end
    if (hist_rd_again1_s6[0]) begin
      hist_rd_half1_s6 = hist_rd_hold_s6[255:0];
    end else if (hist_rd_again1_s6[1]) begin
      hist_rd_half1_s6 = hist_rd_hold_s6[511:256];
    end else if (hist_rd_fwd1_s6[ROW_BITS]) begin
      hist_rd_half1_s6 = hist_rd_fwd1_s6[ROW_BITS-1:0];
    end else begin
      hist_rd_half1_s6 = hist_ram_rdata[hist_rd_macro1_s6];
    end
  end

  assign hist_rd_live_s6 = {hist_rd_half1_s6, hist_rd_half0_s6};
  assign lzc_rd_data_s6 = hist_rd_fresh_s6 ? hist_rd_live_s6 : hist_rd_hold_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_rd_fresh_s6 <= 1'b0;
      hist_hold_ok0    <= 1'b0;
      hist_hold_ok1    <= 1'b0;
      hist_hold_row0   <= {ROW_W{1'b0}};
      hist_hold_row1   <= {ROW_W{1'b0}};
    end else if (lzc_start) begin
      hist_rd_fresh_s6 <= 1'b0;
      hist_hold_ok0    <= 1'b0;
      hist_hold_ok1    <= 1'b0;
    end else begin
      hist_rd_fresh_s6 <= hist_rd_issue;
      if (hist_rd_fresh_s6) begin
        hist_hold_ok0  <= hist_rd_ok0_s6;
        hist_hold_ok1  <= hist_rd_ok1_s6;
        hist_hold_row0 <= hist_rd_row0_s6;
        hist_hold_row1 <= hist_rd_row1_s6;
      end
    end
  end

  always @(posedge clk) begin
    if (hist_rd_fresh_s6) begin
      hist_rd_hold_s6 <= hist_rd_live_s6;
    end
  end

  // copy reads
  assign lzc_copy_data[255:0] =
      hist_copy_fwd0_s1[ROW_BITS] ? hist_copy_fwd0_s1[ROW_BITS-1:0] :
      hist_ram_rdata[hist_copy_macro0_s1];
  assign lzc_copy_data[511:256] =
      hist_copy_fwd1_s1[ROW_BITS] ? hist_copy_fwd1_s1[ROW_BITS-1:0] :
      hist_ram_rdata[hist_copy_macro1_s1];

  assign lzc_raw_data =
      hist_raw_fwd_s1[ROW_BITS] ? hist_raw_fwd_s1[ROW_BITS-1:0] : hist_ram_rdata[hist_raw_macro_s1];

endmodule
