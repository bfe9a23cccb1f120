module en_lzd_hist (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         start,
    input  wire [ 16:0] ulen,
    input  wire         in_done,
    input  wire         sel_valid,
    output wire         sel_ready,
    input  wire [ 12:0] sel_lane,
    input  wire [  3:0] sel_js,
    input  wire [  4:0] sel_je,
    input  wire [ 16:0] sel_lit,
    input  wire [  4:0] sel_nlit,
    input  wire         sel_end,
    input  wire [  2:0] sel_err,
    input  wire [ 31:0] sel_src,
    input  wire [ 95:0] sel_idx,
    input  wire [ 10:0] sel_row1,
    input  wire [ 10:0] sel_row2,
    input  wire [  3:0] sel_ram,
    input  wire         sel_conflict,
    input  wire [ 16:0] lit_avail,
    output wire [ 11:0] lit_rd_word,
    input  wire [511:0] lit_win,
    output wire         lit_discard,
    output wire         ldout_valid,
    input  wire         ldout_ready,
    output wire [255:0] ldout_data,
    output wire [  5:0] ldout_bytes,
    output wire         ldout_last,
    output wire [  2:0] ldout_err,
    output wire         hist_done,
    output wire         hist_free
);

  // verilator lint_off UNUSEDPARAM
  // the shared constants file defines far more names than one unit uses
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer MACROS = 8;
  localparam integer LANE = 16;
  localparam integer OUT_DEPTH = 4;
  localparam integer OUT_W = 256 + 6 + 1 + 3;
  localparam [1:0] SRC_LIT = 2'd0;
  localparam [1:0] SRC_F1 = 2'd1;

  // recent rows, one per macro, and their write state
  reg  [     255:0] rec_row                                           [0:MACROS-1];
  reg  [       7:0] rec_addr                                          [0:MACROS-1];
  reg  [MACROS-1:0] rec_done;

  // issue checks
  reg               c_phase;
  reg  [      11:0] c_lit_word;
  wire [      11:0] c_row = sel_lane[12:1];
  wire [       2:0] c_old = c_row[2:0] - 3'd4;
  wire              c_old_pend = (c_row >= 12'd4) && !rec_done[c_old];
  wire [      17:0] c_lit_end = {1'b0, sel_lit} + {13'd0, sel_nlit};
  wire              c_lit_wait = (c_lit_end > {1'b0, lit_avail});
  wire              c_dr_block;
  wire              c_ok = sel_valid && !c_old_pend && !c_lit_wait && !c_dr_block;
  wire              c_split = sel_conflict && !c_phase;
  wire              c_issue = c_ok && !c_split;
  wire              c_first = c_ok && c_split;
  wire              c_need1 = sel_valid && (!sel_conflict || !c_phase);
  wire              c_need2 = sel_valid && (!sel_conflict || c_phase);

  assign sel_ready   = c_issue;
  assign lit_rd_word = c_lit_word;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_phase    <= 1'b0;
      c_lit_word <= 12'd0;
    end else if (start) begin
      c_phase    <= 1'b0;
      c_lit_word <= 12'd0;
    end else begin
      if (c_first) begin
        c_phase <= 1'b1;
      end else if (c_issue) begin
        c_phase <= 1'b0;
      end
      if (c_issue) begin
        c_lit_word <= c_lit_end[16:5];
      end
    end
  end

  // copy reads
  wire    [      10:0] c_row1b = sel_row1 + 11'd1;
  wire    [      10:0] c_row2b = sel_row2 + 11'd1;
  reg     [MACROS-1:0] cp_need;
  reg     [       7:0] cp_addr                    [0:MACROS-1];

  integer              mac;
  always @(*) begin
    for (mac = 0; mac < MACROS; mac = mac + 1) begin
      cp_need[mac] = 1'b0;
      cp_addr[mac] = 8'd0;
      if (c_need1 && sel_ram[0] && sel_row1[2:0] == mac[2:0]) begin
        cp_need[mac] = 1'b1;
        cp_addr[mac] = sel_row1[10:3];
      end
      if (c_need1 && sel_ram[1] && c_row1b[2:0] == mac[2:0]) begin
        cp_need[mac] = 1'b1;
        cp_addr[mac] = c_row1b[10:3];
      end
      if (c_need2 && sel_ram[2] && sel_row2[2:0] == mac[2:0]) begin
        cp_need[mac] = 1'b1;
        cp_addr[mac] = sel_row2[10:3];
      end
      if (c_need2 && sel_ram[3] && c_row2b[2:0] == mac[2:0]) begin
        cp_need[mac] = 1'b1;
        cp_addr[mac] = c_row2b[10:3];
      end
    end
  end

  wire [MACROS-1:0] cp_rd = c_ok ? cp_need : {MACROS{1'b0}};

  // pending rows take the macros that copies and the drain leave
  wire [MACROS-1:0] dr_claim;
  wire [MACROS-1:0] wr_behind;
  wire [MACROS-1:0] wr_go = ~rec_done & ~cp_rd & ~dr_claim & wr_behind;

  // drain issue
  reg [11:0] dr_row;
  reg dr_s1_valid;
  reg dr_s1_ram;
  reg [2:0] dr_s1_mac;
  reg [255:0] dr_s1_data;
  reg [5:0] dr_s1_bytes;
  reg dr_s1_last;
  reg dr_err_sent;
  reg [16:0] d_out;
  reg d_done;
  reg [2:0] d_err;

  // the drained block is the filling one, or the one before it with all its rows in the macros
  reg dr_old;
  reg dr_live;
  reg [2:0] dr_old_err;
  reg [16:0] dr_ulen_last;
  reg [16:0] fill_ulen_last;

  wire [11:0] dr_last_row = dr_ulen_last[16:5];
  wire [11:0] dr_fill_row = d_out[16:5];
  wire dr_is_last = (dr_row == dr_last_row);
  wire dr_blk_done = dr_old || d_done;
  wire [2:0] dr_blk_err = dr_old ? dr_old_err : d_err;
  wire dr_blk_in_done = dr_old || in_done;
  wire dr_blk_bad = dr_blk_done && (dr_blk_err != EN_LZD_OK);
  wire dr_have = dr_is_last ? (dr_blk_done && !dr_blk_bad && dr_blk_in_done) :
      (dr_old || dr_row < dr_fill_row);
  wire dr_in_rec = !dr_old && (dr_row + 12'd7 >= dr_fill_row);
  wire [2:0] dr_mac = dr_row[2:0];
  wire dr_mac_free = !cp_rd[dr_mac];
  wire [2:0] of_count;
  wire of_room = ({1'b0, of_count} + {3'd0, dr_s1_valid}) < OUT_DEPTH[3:0];
  wire dr_stop = dr_row > dr_last_row;
  wire         dr_go = dr_live && of_room && !dr_stop && !dr_blk_bad && dr_have &&
      (dr_in_rec || dr_mac_free);
  wire dr_ram_rd = dr_go && !dr_in_rec;

  // the previous block drains ahead of the new block's copies, so its words leave without a gap
  wire              dr_old_want = dr_old && dr_live && of_room && !dr_stop && !dr_blk_bad && dr_have;

  assign c_dr_block = dr_old_want && cp_need[dr_mac];

  // rows of a new block overwrite those of the draining one only behind its drain
  genvar w;
  generate
    for (w = 0; w < MACROS; w = w + 1) begin : g_behind
      assign wr_behind[w] = !dr_old || ({1'b0, rec_addr[w], w[2:0]} < dr_row);
    end
  endgenerate

  // the drain goes ahead of a row write, so the oldest block keeps its output rate while it fills
  assign dr_claim = dr_ram_rd ? ({{(MACROS - 1) {1'b0}}, 1'b1} << dr_mac) : {MACROS{1'b0}};
  wire         dr_err_go = dr_live && dr_blk_bad && dr_blk_in_done && !dr_err_sent &&
      !dr_s1_valid && of_room;
  wire [5:0] dr_tail = {1'b0, dr_ulen_last[4:0]} + 6'd1;
  wire dr_drained = !dr_live;

  // a block may start while the one before it drains, and its drain follows once that one is out
  // and only once that drain moves, past what the output queue holds while ldout_ready is low
  assign hist_free = !dr_old && (rec_done == {MACROS{1'b1}}) && (!dr_live || dr_row >= 12'd8);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dr_row         <= 12'd0;
      dr_s1_valid    <= 1'b0;
      dr_err_sent    <= 1'b0;
      dr_old         <= 1'b0;
      dr_live        <= 1'b0;
      dr_old_err     <= EN_LZD_OK;
      dr_ulen_last   <= 17'd0;
      fill_ulen_last <= 17'd0;
    end else begin
      dr_s1_valid <= dr_go;
      if (start) begin
        fill_ulen_last <= ulen - 17'd1;
      end
      if (start && dr_drained) begin
        dr_live      <= 1'b1;
        dr_row       <= 12'd0;
        dr_err_sent  <= 1'b0;
        dr_ulen_last <= ulen - 17'd1;
      end else if (dr_old && dr_drained) begin
        dr_old       <= 1'b0;
        dr_live      <= 1'b1;
        dr_row       <= 12'd0;
        dr_err_sent  <= 1'b0;
        dr_ulen_last <= fill_ulen_last;
      end else begin
        if ((dr_go && dr_is_last) || dr_err_go) begin
          dr_live <= 1'b0;
        end
        if (start) begin
          dr_old     <= 1'b1;
          dr_old_err <= d_err;
        end
        if (dr_go) begin
          dr_row <= dr_row + 12'd1;
        end
        if (dr_err_go) begin
          dr_err_sent <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (dr_go) begin
      dr_s1_ram   <= !dr_in_rec;
      dr_s1_mac   <= dr_mac;
      dr_s1_data  <= rec_row[dr_mac];
      dr_s1_bytes <= dr_is_last ? dr_tail : 6'd32;
      dr_s1_last  <= dr_is_last;
    end
  end

  // macros
  wire [255:0] ram_rdata[0:MACROS-1];

  genvar g;
  generate
    for (g = 0; g < MACROS; g = g + 1) begin : g_mac
      wire       ram_wr = wr_go[g];
      wire       ram_dr = dr_ram_rd && (dr_mac == g);
      wire [7:0] ram_addr = cp_rd[g] ? cp_addr[g] : ram_wr ? rec_addr[g] : dr_row[10:3];

      en_ram_sp #(
          .WIDTH(256),
          .DEPTH(256),
          .HOLD (0)
      ) u_ram (
          .clk  (clk),
          .en   (cp_rd[g] || ram_wr || ram_dr),
          .we   (!cp_rd[g] && ram_wr),
          .addr (ram_addr),
          .wdata(rec_row[g]),
          .rdata(ram_rdata[g])
      );
    end
  endgenerate

  // data stage registers
  reg         d_valid;
  reg         d_cap;
  reg         d_hold_use;
  reg [ 11:0] d_lane;
  reg [  3:0] d_js;
  reg [  4:0] d_je;
  reg         d_end;
  reg [  2:0] d_end_err;
  reg [ 31:0] d_src;
  reg [ 95:0] d_idx;
  reg [  2:0] d_row1;
  reg [  2:0] d_row2;
  reg [  3:0] d_ram;
  reg [511:0] d_lwin;
  reg [511:0] d_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid <= 1'b0;
      d_cap   <= 1'b0;
    end else if (start) begin
      d_valid <= 1'b0;
      d_cap   <= 1'b0;
    end else begin
      d_valid <= c_issue;
      d_cap   <= c_first;
    end
  end

  always @(posedge clk) begin
    if (c_ok) begin
      d_hold_use <= sel_conflict;
      d_lane     <= sel_lane[11:0];
      d_js       <= sel_js;
      d_je       <= sel_je;
      d_end      <= sel_end;
      d_end_err  <= sel_err;
      d_src      <= sel_src;
      d_idx      <= sel_idx;
      d_row1     <= sel_row1[2:0];
      d_row2     <= sel_row2[2:0];
      d_ram      <= sel_ram;
      d_lwin     <= lit_win;
    end
  end

  // fetched windows
  wire [  2:0] d_row1b = d_row1 + 3'd1;
  wire [  2:0] d_row2b = d_row2 + 3'd1;
  wire [255:0] d_f1a = d_ram[0] ? ram_rdata[d_row1] : rec_row[d_row1];
  wire [255:0] d_f1b = d_ram[1] ? ram_rdata[d_row1b] : rec_row[d_row1b];
  wire [255:0] d_f2a = d_ram[2] ? ram_rdata[d_row2] : rec_row[d_row2];
  wire [255:0] d_f2b = d_ram[3] ? ram_rdata[d_row2b] : rec_row[d_row2b];
  wire [511:0] d_f1_live = {d_f1b, d_f1a};
  wire [511:0] d_f1 = d_hold_use ? d_hold : d_f1_live;
  wire [511:0] d_f2 = {d_f2b, d_f2a};

  always @(posedge clk) begin
    if (d_cap) begin
      d_hold <= d_f1_live;
    end
  end

  // lane bytes
  reg [127:0] d_bytes;
  reg [15:0] d_en;
  reg [5:0] d_sel_idx;

  integer pos;
  always @(*) begin
    for (pos = 0; pos < LANE; pos = pos + 1) begin
      d_sel_idx = d_idx[pos*6+:6];
      case (d_src[pos*2+:2])
        SRC_LIT: d_bytes[pos*8+:8] = d_lwin[d_sel_idx*8+:8];
        SRC_F1:  d_bytes[pos*8+:8] = d_f1[d_sel_idx*8+:8];
        default: d_bytes[pos*8+:8] = d_f2[d_sel_idx*8+:8];
      endcase
      d_en[pos] = (pos[4:0] >= {1'b0, d_js}) && (pos[4:0] < d_je);
    end
  end

  wire    [10:0] d_row = d_lane[11:1];
  wire    [ 2:0] d_slot = d_row[2:0];
  wire    [16:0] d_out_next = d_out + {12'd0, d_je} - {13'd0, d_js};

  // the part-filled last row also goes to its macro, so the next block can reuse the recent rows
  wire           d_row_tail = d_valid && d_end && (d_out_next[4:0] != 5'd0);
  wire           d_row_full = d_valid && ((d_lane[0] && (d_je == 5'd16)) || d_row_tail);

  // recent rows and the written flags
  integer        slot;
  integer        bpos;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_done <= {MACROS{1'b1}};
      d_out    <= 17'd0;
      d_done   <= 1'b0;
      d_err    <= EN_LZD_OK;
    end else if (start) begin
      rec_done <= {MACROS{1'b1}};
      d_out    <= 17'd0;
      d_done   <= 1'b0;
      d_err    <= EN_LZD_OK;
    end else begin
      for (slot = 0; slot < MACROS; slot = slot + 1) begin
        if (wr_go[slot]) begin
          rec_done[slot] <= 1'b1;
        end
      end
      if (d_row_full) begin
        rec_done[d_slot] <= 1'b0;
      end
      if (d_valid) begin
        d_out <= d_out_next;
      end
      if (d_valid && d_end) begin
        d_done <= 1'b1;
        d_err  <= d_end_err;
      end
    end
  end

  always @(posedge clk) begin
    if (d_valid) begin
      for (bpos = 0; bpos < LANE; bpos = bpos + 1) begin
        if (d_en[bpos]) begin
          rec_row[d_slot][{d_lane[0], bpos[3:0]}*8+:8] <= d_bytes[bpos*8+:8];
        end
      end
    end
    if (d_row_full) begin
      rec_addr[d_slot] <= d_row[10:3];
    end
  end

  assign lit_discard = d_done;

  // output words
  wire [OUT_W-1:0] of_in_data;
  wire             of_in_valid = dr_s1_valid || dr_err_go;
  wire [OUT_W-1:0] of_out_data;
  // verilator lint_off UNUSEDSIGNAL
  // the drain counts its words in flight against the fill, so the fifo never refuses one
  wire             of_in_ready;
  // verilator lint_on UNUSEDSIGNAL
  wire [    255:0] of_word = dr_s1_ram ? ram_rdata[dr_s1_mac] : dr_s1_data;

  assign of_in_data = dr_s1_valid ? {EN_LZD_OK, dr_s1_last, dr_s1_bytes, of_word} :
      {dr_blk_err, 1'b1, 6'd0, 256'd0};

  en_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (of_in_valid),
      .in_ready (of_in_ready),
      .in_data  (of_in_data),
      .out_valid(ldout_valid),
      .out_ready(ldout_ready),
      .out_data (of_out_data),
      .count    (of_count)
  );

  assign ldout_data  = of_out_data[255:0];
  assign ldout_bytes = of_out_data[261:256];
  assign ldout_last  = of_out_data[262];
  assign ldout_err   = of_out_data[265:263];
  assign hist_done   = d_done;

endmodule
