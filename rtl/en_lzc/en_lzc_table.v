module en_lzc_table (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         lzc_stall,
    input  wire         lzc_start,
    input  wire         lzc_valid_s1,
    input  wire [ 12:0] lzc_index_s1,
    input  wire [ 16:0] lzc_rem_s1,
    input  wire [191:0] lzc_bytes_s1,
    input  wire         lzc_last_s1,
    output reg          lzc_valid_s5,
    output reg  [ 12:0] lzc_index_s5,
    output reg  [ 16:0] lzc_rem_s5,
    output reg  [191:0] lzc_bytes_s5,
    output reg          lzc_last_s5,
    output reg  [ 15:0] lzc_chain_s5
);

  localparam integer POSITIONS = 8;
  localparam integer BANKS = 16;
  localparam integer HASH_W = 12;
  localparam integer SLOT_W = 8;
  localparam integer KEY_W = 32;
  localparam integer POS_W = 16;
  localparam integer ENTRY_W = POS_W + KEY_W;
  localparam integer ENTRIES = 4096;
  localparam integer CUR_BYTE = 8;

  integer                 k;
  integer                 j;
  integer                 b;

  // hash
  reg     [    KEY_W-1:0] table_key_s1      [0:POSITIONS-1];
  reg     [    KEY_W-1:0] table_mix_s1      [0:POSITIONS-1];
  reg     [   HASH_W-1:0] table_hash_s1     [0:POSITIONS-1];
  reg     [POSITIONS-1:0] table_hashable_s1;
  reg     [POSITIONS-1:0] table_cand_ok_s1;
  reg     [POSITIONS-1:0] table_win_s1;
  reg     [POSITIONS-1:0] table_pick_s1     [0:BANKS-1];

  always @(*) begin
    for (k = 0; k < POSITIONS; k = k + 1) begin
      table_key_s1[k] = lzc_bytes_s1[(CUR_BYTE+k)*8+:KEY_W];
      table_mix_s1[k] = table_key_s1[k] ^ (table_key_s1[k] >> 13) ^ (table_key_s1[k] << 7);
      table_hash_s1[k]     = table_mix_s1[k][HASH_W-1:0] ^ table_mix_s1[k][12+:HASH_W] ^
          {4'd0, table_mix_s1[k][24+:8]};
      table_hashable_s1[k] = lzc_rem_s1 >= (k[16:0] + 17'd4);
      table_cand_ok_s1[k] = lzc_rem_s1 >= (k[16:0] + 17'd13);
    end

    // bank winners, lowest position first
    for (k = 0; k < POSITIONS; k = k + 1) begin
      table_win_s1[k] = table_hashable_s1[k];
      for (j = 0; j < k; j = j + 1) begin
        if (table_hashable_s1[j] && (table_hash_s1[j][3:0] == table_hash_s1[k][3:0])) begin
          table_win_s1[k] = 1'b0;
        end
      end
    end
    for (b = 0; b < BANKS; b = b + 1) begin
      for (k = 0; k < POSITIONS; k = k + 1) begin
        table_pick_s1[b][k] = table_win_s1[k] && (table_hash_s1[k][3:0] == b[3:0]);
      end
    end
  end

  reg                 table_valid_s2;
  reg [         12:0] table_index_s2;
  reg [         16:0] table_rem_s2;
  reg [        191:0] table_bytes_s2;
  reg                 table_last_s2;
  reg [   HASH_W-1:0] table_hash_s2     [0:POSITIONS-1];
  reg [    KEY_W-1:0] table_key_s2      [0:POSITIONS-1];
  reg [POSITIONS-1:0] table_cand_ok_s2;
  reg [POSITIONS-1:0] table_win_s2;
  reg [POSITIONS-1:0] table_pick_s2     [0:BANKS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_valid_s2 <= 1'b0;
    end else if (lzc_start) begin
      table_valid_s2 <= 1'b0;
    end else if (!lzc_stall) begin
      table_valid_s2 <= lzc_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (!lzc_stall) begin
      table_index_s2    <= lzc_index_s1;
      table_rem_s2      <= lzc_rem_s1;
      table_bytes_s2    <= lzc_bytes_s1;
      table_last_s2     <= lzc_last_s1;
      table_cand_ok_s2  <= table_cand_ok_s1;
      table_win_s2      <= table_win_s1;
      for (k = 0; k < POSITIONS; k = k + 1) begin
        table_hash_s2[k] <= table_hash_s1[k];
        table_key_s2[k]  <= table_key_s1[k];
      end
      for (b = 0; b < BANKS; b = b + 1) begin
        table_pick_s2[b] <= table_pick_s1[b];
      end
    end
  end

  // bank requests
  reg [    BANKS-1:0] table_bank_used_s2;
  reg [   SLOT_W-1:0] table_slot_s2      [0:BANKS-1];
  reg [  ENTRY_W-1:0] table_entry_s2     [0:BANKS-1];

  always @(*) begin
    for (b = 0; b < BANKS; b = b + 1) begin
      table_bank_used_s2[b] = |table_pick_s2[b];
      table_slot_s2[b]      = {SLOT_W{1'b0}};
      table_entry_s2[b]     = {ENTRY_W{1'b0}};
      for (k = 0; k < POSITIONS; k = k + 1) begin
        if (table_pick_s2[b][k]) begin
          table_slot_s2[b]  = table_slot_s2[b] | table_hash_s2[k][HASH_W-1:4];
          table_entry_s2[b] = table_entry_s2[b] | {table_key_s2[k], table_index_s2, k[2:0]};
        end
      end
    end
  end

  // table banks, each insert written in the cycle after its lookup
  // the macros leave a read of the word being written undefined, so a lookup of the entry that the
  // previous window writes in the same cycle is not read and takes the written entry instead
  wire [ENTRY_W-1:0] table_rd_data_s3  [0:BANKS-1];
  reg  [  BANKS-1:0] table_wr_valid_s3;
  reg  [ SLOT_W-1:0] table_wr_slot_s3  [0:BANKS-1];
  reg  [ENTRY_W-1:0] table_wr_entry_s3 [0:BANKS-1];
  reg  [  BANKS-1:0] table_fwd_s3;
  reg  [ENTRY_W-1:0] table_fwd_entry_s3[0:BANKS-1];

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire table_access_s2 = table_valid_s2 && !lzc_stall && table_bank_used_s2[bank];
      wire               table_hit_s2 = table_wr_valid_s3[bank] &&
          (table_wr_slot_s3[bank] == table_slot_s2[bank]);
      wire [ENTRY_W-1:0] table_bank_data_s3;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          table_wr_valid_s3[bank] <= 1'b0;
          table_fwd_s3[bank]      <= 1'b0;
        end else begin
          table_wr_valid_s3[bank] <= table_access_s2;
          if (table_access_s2) begin
            table_fwd_s3[bank] <= table_hit_s2;
          end
        end
      end

      always @(posedge clk) begin
        if (table_access_s2) begin
          table_wr_slot_s3[bank]   <= table_slot_s2[bank];
          table_wr_entry_s3[bank]  <= table_entry_s2[bank];
          table_fwd_entry_s3[bank] <= table_wr_entry_s3[bank];
        end
      end

      assign table_rd_data_s3[bank] = table_fwd_s3[bank] ? table_fwd_entry_s3[bank] :
          table_bank_data_s3;

      // a stall can leave the looked-up entry in s3 for several cycles, so the bank keeps its copy
      en_ram_1r1w #(
          .WIDTH(ENTRY_W),
          .DEPTH(256),
          .HOLD (1)
      ) u_bank (
          .clk    (clk),
          .rd_en  (table_access_s2 && !table_hit_s2),
          .rd_addr(table_slot_s2[bank]),
          .rd_data(table_bank_data_s3),
          .wr_en  (table_wr_valid_s3[bank]),
          .wr_addr(table_wr_slot_s3[bank]),
          .wr_data(table_wr_entry_s3[bank])
      );
    end
  endgenerate

  // valid vector, bank-major so that every bank reads and sets one bit
  reg [ENTRIES-1:0] table_valid;
  reg [  BANKS-1:0] table_valid_bit_s2;

  always @(*) begin
    for (b = 0; b < BANKS; b = b + 1) begin
      table_valid_bit_s2[b] = table_valid[{b[3:0], table_slot_s2[b]}];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_valid <= {ENTRIES{1'b0}};
    end else if (lzc_start) begin
      table_valid <= {ENTRIES{1'b0}};
    end else if (table_valid_s2 && !lzc_stall) begin
      for (b = 0; b < BANKS; b = b + 1) begin
        if (table_bank_used_s2[b]) begin
          table_valid[{b[3:0], table_slot_s2[b]}] <= 1'b1;
        end
      end
    end
  end

  reg                 table_valid_s3;
  reg [         12:0] table_index_s3;
  reg [         16:0] table_rem_s3;
  reg [        191:0] table_bytes_s3;
  reg                 table_last_s3;
  reg [          3:0] table_bank_s3      [0:POSITIONS-1];
  reg [    KEY_W-1:0] table_key_s3       [0:POSITIONS-1];
  reg [POSITIONS-1:0] table_live_s3;
  reg [    BANKS-1:0] table_valid_bit_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_valid_s3 <= 1'b0;
    end else if (lzc_start) begin
      table_valid_s3 <= 1'b0;
    end else if (!lzc_stall) begin
      table_valid_s3 <= table_valid_s2;
    end
  end

  always @(posedge clk) begin
    if (!lzc_stall) begin
      table_index_s3 <= table_index_s2;
      table_rem_s3 <= table_rem_s2;
      table_bytes_s3 <= table_bytes_s2;
      table_last_s3 <= table_last_s2;
      table_live_s3 <= table_win_s2 & table_cand_ok_s2;
      table_valid_bit_s3 <= table_valid_bit_s2;
      for (k = 0; k < POSITIONS; k = k + 1) begin
        table_bank_s3[k] <= table_hash_s2[k][3:0];
        table_key_s3[k]  <= table_key_s2[k];
      end
    end
  end

  // candidates
  reg [ENTRY_W-1:0] table_entry_s3[0:POSITIONS-1];
  reg [POSITIONS-1:0] table_accept_s3;
  reg [POS_W-1:0] table_offset_s3[0:POSITIONS-1];

  always @(*) begin
    for (k = 0; k < POSITIONS; k = k + 1) begin
      table_entry_s3[k] = table_rd_data_s3[table_bank_s3[k]];
      table_accept_s3[k] = table_live_s3[k] && table_valid_bit_s3[table_bank_s3[k]] &&
          (table_entry_s3[k][POS_W+:KEY_W] == table_key_s3[k]);
      table_offset_s3[k] = {table_index_s3, k[2:0]} - table_entry_s3[k][POS_W-1:0];
    end
  end

  reg                 table_valid_s4;
  reg [         12:0] table_index_s4;
  reg [         16:0] table_rem_s4;
  reg [        191:0] table_bytes_s4;
  reg                 table_last_s4;
  reg [POSITIONS-1:0] table_accept_s4;
  reg [    POS_W-1:0] table_offset_s4 [0:POSITIONS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_valid_s4 <= 1'b0;
    end else if (lzc_start) begin
      table_valid_s4 <= 1'b0;
    end else if (!lzc_stall) begin
      table_valid_s4 <= table_valid_s3;
    end
  end

  always @(posedge clk) begin
    if (!lzc_stall) begin
      table_index_s4  <= table_index_s3;
      table_rem_s4    <= table_rem_s3;
      table_bytes_s4  <= table_bytes_s3;
      table_last_s4   <= table_last_s3;
      table_accept_s4 <= table_accept_s3;
      for (k = 0; k < POSITIONS; k = k + 1) begin
        table_offset_s4[k] <= table_offset_s3[k];
      end
    end
  end

  // chain offset
  reg [POS_W-1:0] table_chain;
  reg [POS_W-1:0] table_chain_next_s4;
  reg [POS_W-1:0] table_first_s4;
  reg table_keep_s4;

  always @(*) begin
    table_keep_s4  = 1'b0;
    table_first_s4 = {POS_W{1'b0}};
    for (k = POSITIONS - 1; k >= 0; k = k - 1) begin
      if (table_accept_s4[k]) begin
        table_first_s4 = table_offset_s4[k];
        if (table_offset_s4[k] == table_chain) begin
          table_keep_s4 = 1'b1;
        end
      end
    end
    if ((table_accept_s4 == {POSITIONS{1'b0}}) || table_keep_s4) begin
      table_chain_next_s4 = table_chain;
    end else begin
      table_chain_next_s4 = table_first_s4;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_chain  <= {POS_W{1'b0}};
      lzc_valid_s5 <= 1'b0;
    end else if (lzc_start) begin
      table_chain  <= {POS_W{1'b0}};
      lzc_valid_s5 <= 1'b0;
    end else if (!lzc_stall) begin
      lzc_valid_s5 <= table_valid_s4;
      if (table_valid_s4) begin
        table_chain <= table_chain_next_s4;
      end
    end
  end

  always @(posedge clk) begin
    if (!lzc_stall) begin
      lzc_index_s5 <= table_index_s4;
      lzc_rem_s5   <= table_rem_s4;
      lzc_bytes_s5 <= table_bytes_s4;
      lzc_last_s5  <= table_last_s4;
      lzc_chain_s5 <= table_chain_next_s4;
    end
  end

endmodule
