// en_hfc_enc reduced to its table banks and output buffer writes: a started block writes every
// word of its head and stream regions, one per cycle, each byte holding bits 1:0 of the header's
// CRC field, then 2'b10, then the word number
module en_hfc_enc #(
    parameter integer LANES = 16
) (
    input clk,
    input rst_n,

    input         tab_valid,
    input         tab_cls,
    input  [ 7:0] tab_sym,
    input  [ 3:0] tab_len,
    input  [10:0] tab_code,
    output        tab_free,
    input         bank_load,

    input          start_valid,
    output         start_ready,
    input          start_raw,
    input  [ 16:0] start_len,
    input  [ 16:0] start_lit,
    input  [ 16:0] start_seq,
    input  [ 16:0] start_plen,
    input  [191:0] start_slen,
    input  [ 31:0] start_hcrc,
    input  [ 31:0] start_crc,

    output         src_rd,
    output [ 10:0] src_addr,
    input  [255:0] src_data,

    output         dst_wr,
    output [ 10:0] dst_addr,
    output [255:0] dst_data,

    output reg done,
    output     busy
);

  localparam integer WAIT_MAX = 2;

  logic free_start;
  logic [1:0] wait_start;

  logic [1:0] bank_loaded;
  logic       bank_wr;
  logic       bank_rd;
  logic       enc_busy;
  logic [1:0] enc_tag;
  logic [10:0] enc_word;
  logic [10:0] enc_last;

  // words of the head and stream regions
  logic [10:0] words;
  always @(*) begin
    words = 11'd10;
    for (int s = 0; s < 12; s++) begin
      words = words + 11'((start_slen[16*s+:16] + 16'd31) >> 5);
    end
  end

  assign tab_free = !bank_loaded[bank_wr];
  assign start_ready = !enc_busy && bank_loaded[bank_rd] && (free_start || wait_start == WAIT_MAX);
  assign busy = enc_busy;
  assign src_rd = 1'b0;
  assign src_addr = 11'd0;
  assign dst_wr = enc_busy;
  assign dst_addr = enc_word;
  assign dst_data = {32{enc_tag, 2'b10, enc_word[3:0]}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_loaded <= 2'b00;
      bank_wr     <= 1'b0;
      bank_rd     <= 1'b0;
      enc_busy    <= 1'b0;
      done        <= 1'b0;
      wait_start  <= 2'd0;
    end else begin
      wait_start <= (start_valid && !start_ready && !enc_busy && bank_loaded[bank_rd]) ?
          wait_start + 2'd1 : 2'd0;
      done <= 1'b0;
      if (bank_load) begin
        bank_loaded[bank_wr] <= 1'b1;
        bank_wr              <= !bank_wr;
      end
      if (start_valid && start_ready) begin
        enc_busy <= 1'b1;
        enc_tag  <= start_hcrc[1:0];
        enc_word <= 11'd0;
        enc_last <= words - 11'd1;
      end
      if (enc_busy) begin
        enc_word <= enc_word + 11'd1;
        if (enc_word == enc_last) begin
          enc_busy <= 1'b0;
          done     <= 1'b1;
          bank_loaded[bank_rd] <= 1'b0;
          bank_rd  <= !bank_rd;
        end
      end
    end
  end

endmodule
