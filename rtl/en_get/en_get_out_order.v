module en_get_out_order (
    input wire clk,
    input wire rst_n,

    // blocks in stream order
    input  wire        ord_valid,
    output wire        ord_ready,
    input  wire [ 1:0] ord_src,
    input  wire [16:0] ord_ulen,
    input  wire [31:0] ord_crc,
    input  wire        ord_end,
    input  wire        ord_bad,

    // decompressor output
    input  wire [  1:0] ldout_valid,
    output wire [  1:0] ldout_ready,
    input  wire [511:0] ldout_data,
    input  wire [ 11:0] ldout_bytes,
    input  wire [  1:0] ldout_last,
    input  wire [  5:0] ldout_err,

    // raw payloads
    input  wire         raw_valid,
    output wire         raw_ready,
    input  wire [255:0] raw_data,
    input  wire [  5:0] raw_bytes,
    input  wire         raw_last,

    // object bytes in order, last on the job's end
    output wire         out_valid,
    input  wire         out_ready,
    output wire [255:0] out_data,
    output wire [  5:0] out_bytes,
    output wire         out_last,

    // job status at its end
    output wire sts_valid,
    input  wire sts_ready,
    output wire sts_bad
);

  // verilator lint_off UNUSEDPARAM
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam [1:0] SRC_ENG0 = 2'd0;
  localparam [1:0] SRC_ENG1 = 2'd1;
  localparam [31:0] CRC_INIT = 32'hFFFF_FFFF;

  // output word
  reg          word_valid_s1;
  reg  [255:0] word_data_s1;
  reg  [  5:0] word_bytes_s1;
  reg          word_end_s1;
  reg          word_endbad_s1;
  reg          word_blast_s1;
  reg          word_lenok_s1;
  reg          word_err_s1;
  reg  [ 31:0] word_crc_s1;

  // block check
  reg          check_valid_s2;
  reg          check_lenok_s2;
  reg          check_err_s2;
  reg  [ 31:0] check_crc_s2;
  reg  [ 31:0] crc_state;
  wire [ 31:0] crc_next;
  reg  [ 16:0] block_count;
  reg          job_bad;

  wire         word_fire = word_valid_s1 && out_ready && (!word_end_s1 || sts_ready);
  wire         word_free = !word_valid_s1 || word_fire;

  // source of the oldest block
  wire         src_eng0 = ord_valid && !ord_end && ord_src == SRC_ENG0;
  wire         src_eng1 = ord_valid && !ord_end && ord_src == SRC_ENG1;
  wire         src_raw = ord_valid && !ord_end && !src_eng0 && !src_eng1;
  wire         src_end = ord_valid && ord_end;

  assign ldout_ready = {src_eng1 && word_free, src_eng0 && word_free};
  assign raw_ready   = src_raw && word_free;

  wire         take_eng0 = ldout_valid[0] && ldout_ready[0];
  wire         take_eng1 = ldout_valid[1] && ldout_ready[1];
  wire         take_raw = raw_valid && raw_ready;
  wire         take_end = src_end && word_free;
  wire         take_word = take_eng0 || take_eng1 || take_raw;

  reg  [255:0] src_data;
  reg  [  5:0] src_bytes;
  reg          src_last;
  reg          src_err;

  always @(*) begin
    if (src_eng1) begin
      src_data  = ldout_data[256+:256];
      src_bytes = ldout_bytes[6+:6];
      src_last  = ldout_last[1];
      src_err   = ldout_err[3+:3] != EN_LZD_OK;
    end else if (src_eng0) begin
      src_data  = ldout_data[0+:256];
      src_bytes = ldout_bytes[0+:6];
      src_last  = ldout_last[0];
      src_err   = ldout_err[0+:3] != EN_LZD_OK;
    end else begin
      src_data  = raw_data;
      src_bytes = raw_bytes;
      src_last  = raw_last;
      src_err   = 1'b0;
    end
  end

  wire [16:0] block_total = block_count + {11'd0, src_bytes};

  assign ord_ready = take_end || (take_word && src_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_s1 <= 1'b0;
      block_count   <= 17'd0;
    end else begin
      if (take_word || take_end) word_valid_s1 <= 1'b1;
      else if (word_fire) word_valid_s1 <= 1'b0;
      if (take_word) block_count <= src_last ? 17'd0 : block_total;
    end
  end

  // an engine may stop short of ulen only with an error, so a count that misses is corrupt
  always @(posedge clk) begin
    if (take_word || take_end) begin
      word_data_s1   <= take_end ? 256'd0 : src_data;
      word_bytes_s1  <= take_end ? 6'd0 : src_bytes;
      word_end_s1    <= take_end;
      word_endbad_s1 <= ord_bad;
      word_blast_s1  <= take_word && src_last;
      word_lenok_s1  <= block_total == ord_ulen;
      word_err_s1    <= src_err;
      word_crc_s1    <= ord_crc;
    end
  end

  assign out_valid = word_valid_s1 && (!word_end_s1 || sts_ready);
  assign out_data  = word_data_s1;
  assign out_bytes = word_bytes_s1;
  assign out_last  = word_end_s1;

  // block crc, data term registered inside
  en_crc32c_32p u_crc (
      .clk    (clk),
      .data   (word_data_s1),
      .bytes  (word_fire ? word_bytes_s1 : 6'd0),
      .crc_in (crc_state),
      .crc_out(crc_next)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_s2 <= 1'b0;
      crc_state      <= CRC_INIT;
    end else begin
      check_valid_s2 <= word_fire && word_blast_s1;
      crc_state      <= check_valid_s2 ? CRC_INIT : crc_next;
    end
  end

  always @(posedge clk) begin
    if (word_fire) begin
      check_lenok_s2 <= word_lenok_s1;
      check_err_s2   <= word_err_s1;
      check_crc_s2   <= word_crc_s1;
    end
  end

  wire check_bad = check_valid_s2 && (!check_lenok_s2 || check_err_s2 || ~crc_next != check_crc_s2);

  // job status
  assign sts_valid = word_valid_s1 && word_end_s1 && out_ready;
  assign sts_bad   = job_bad || check_bad || word_endbad_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_bad <= 1'b0;
    end else if (word_fire && word_end_s1) begin
      job_bad <= 1'b0;
    end else if (check_bad) begin
      job_bad <= 1'b1;
    end
  end

endmodule
