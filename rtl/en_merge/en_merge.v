module en_merge #(
    parameter integer WORD_BYTES = 32
) (
    input clk,
    input rst_n,

    // dispatch order from en_split
    input            disp_valid,
    output           disp_ready,
    input      [1:0] disp_eng,
    input      [3:0] disp_job,
    input      [2:0] disp_tag,
    input            disp_last,
    output reg       taken,

    // finished blocks from the compressors
    input [3:0] binfo_valid,
    output [3:0] binfo_ready,
    input [15:0] binfo_job,
    input [11:0] binfo_tag,
    input [67:0] binfo_slen,
    input [3:0] binfo_raw,
    input [127:0] binfo_crc,
    input [3:0] bdat_valid,
    output [3:0] bdat_ready,
    input [4*8*WORD_BYTES-1:0] bdat_data,
    input [3:0] bdat_last,

    // object stream
    output                        obj_valid,
    input                         obj_ready,
    output [    8*WORD_BYTES-1:0] obj_data,
    output [$clog2(WORD_BYTES):0] obj_bytes,
    output                        obj_last,
    output [                 3:0] obj_job,
    output [                31:0] obj_clen,

    output reg merge_order_err
);

  // verilator lint_off UNUSEDPARAM
  // the shared constants file defines far more names than one unit uses
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer ENG = EN_ENGINES;
  localparam integer ENG_W = EN_ENG_W;
  localparam integer JOB_W = EN_JOB_W;
  localparam integer TAG_W = EN_TAG_W;
  localparam integer SLEN_W = EN_BHDR_SLEN_W;
  localparam integer DW = 8 * WORD_BYTES;
  localparam integer HDR_W = 8 * EN_HDR_BYTES;
  localparam integer CLEN_W = EN_LEN_W;
  localparam integer BYTES_W = $clog2(WORD_BYTES) + 1;
  localparam integer HSIZE_W = SLEN_W + 1;

  // a chunk is one payload word, with the block header in front of the first
  localparam integer CHUNK_BYTES = WORD_BYTES + EN_HDR_BYTES;
  localparam integer CHUNK_W = 8 * CHUNK_BYTES;
  localparam integer SPAN_W = DW + CHUNK_W;
  localparam integer SHIFT_W = BYTES_W - 1;
  localparam integer CHUNK_CNT_W = BYTES_W + 1;
  localparam [BYTES_W-1:0] WORD_FULL = WORD_BYTES[BYTES_W-1:0];
  localparam [CHUNK_CNT_W-1:0] HDR_BYTES = EN_HDR_BYTES[CHUNK_CNT_W-1:0];

  // header fifo fields
  localparam integer HQ_W = ENG_W + JOB_W + 1 + HDR_W + HSIZE_W + BYTES_W;
  localparam integer HQ_LASTN_LO = 0;
  localparam integer HQ_HSIZE_LO = BYTES_W;
  localparam integer HQ_HDR_LO = HQ_HSIZE_LO + HSIZE_W;
  localparam integer HQ_OBJ_LAST = HQ_HDR_LO + HDR_W;
  localparam integer HQ_JOB_LO = HQ_OBJ_LAST + 1;
  localparam integer HQ_ENG_LO = HQ_JOB_LO + JOB_W;

  // object fifo fields
  localparam integer OQ_W = DW + BYTES_W + 1 + JOB_W + CLEN_W;

  // header fetch, one dispatch entry and its block info together
  wire hq_in_ready;
  wire hq_out_valid;
  wire hq_out_ready;
  wire [HQ_W-1:0] hq_out_data;
  // verilator lint_off UNUSEDSIGNAL
  // fill levels are not needed, the ready outputs cover them
  wire [1:0] hq_count;
  // verilator lint_on UNUSEDSIGNAL

  wire [JOB_W-1:0] info_job = binfo_job[disp_eng*JOB_W+:JOB_W];
  wire [TAG_W-1:0] info_tag = binfo_tag[disp_eng*TAG_W+:TAG_W];
  wire [SLEN_W-1:0] info_slen = binfo_slen[disp_eng*SLEN_W+:SLEN_W];
  wire info_raw = binfo_raw[disp_eng];
  wire [31:0] info_crc = binfo_crc[disp_eng*32+:32];
  wire hdr_take = disp_valid && binfo_valid[disp_eng] && hq_in_ready;
  wire order_bad = (info_job != disp_job) || (info_tag != disp_tag);

  wire [HDR_W-1:0] hdr_word = {info_crc, info_raw, {(EN_BHDR_RAW - SLEN_W) {1'b0}}, info_slen};
  wire [HSIZE_W-1:0] hdr_size = {1'b0, info_slen} + EN_HDR_BYTES[HSIZE_W-1:0];
  wire [BYTES_W-1:0] hdr_lastn = (info_slen[SHIFT_W-1:0] == 0) ? WORD_FULL : {1'b0, info_slen[SHIFT_W-1:0]};

  assign disp_ready = hdr_take;

  genvar eng;
  generate
    for (eng = 0; eng < ENG; eng = eng + 1) begin : g_info
      assign binfo_ready[eng] = hdr_take && (disp_eng == eng);
    end
  endgenerate

  en_fifo #(
      .WIDTH(HQ_W),
      .DEPTH(2)
  ) u_hdr_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hdr_take),
      .in_ready (hq_in_ready),
      .in_data  ({disp_eng, disp_job, disp_last, hdr_word, hdr_size, hdr_lastn}),
      .out_valid(hq_out_valid),
      .out_ready(hq_out_ready),
      .out_data (hq_out_data),
      .count    (hq_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_order_err <= 1'b0;
    end else if (hdr_take && order_bad) begin
      merge_order_err <= 1'b1;
    end
  end

  // current block
  reg                    merge_cur_valid;
  reg  [      ENG_W-1:0] merge_cur_eng;
  reg  [      JOB_W-1:0] merge_cur_job;
  reg                    merge_cur_first;
  reg                    merge_cur_obj_last;
  reg  [      HDR_W-1:0] merge_cur_hdr;
  reg  [    BYTES_W-1:0] merge_cur_lastn;
  reg  [     CLEN_W-1:0] merge_cur_clen;
  reg  [     CLEN_W-1:0] merge_clen_acc;

  // chunk register
  reg                    merge_chunk_valid_s1;
  reg  [    CHUNK_W-1:0] merge_chunk_data_s1;
  reg  [CHUNK_CNT_W-1:0] merge_chunk_bytes_s1;
  reg                    merge_chunk_end_s1;
  reg  [      JOB_W-1:0] merge_chunk_job_s1;
  reg  [     CLEN_W-1:0] merge_chunk_clen_s1;

  wire                   pack_accept;
  wire                   chunk_load = !merge_chunk_valid_s1 || pack_accept;
  wire [         DW-1:0] word_in = bdat_data[merge_cur_eng*DW+:DW];
  wire                   word_last = bdat_last[merge_cur_eng];
  wire                   word_take = merge_cur_valid && bdat_valid[merge_cur_eng] && chunk_load;
  wire                   blk_end = word_take && word_last;
  wire                   cur_load = (!merge_cur_valid || blk_end) && hq_out_valid;

  wire [    HSIZE_W-1:0] hq_hsize = hq_out_data[HQ_HSIZE_LO+:HSIZE_W];
  wire                   hq_obj_last = hq_out_data[HQ_OBJ_LAST];

  assign hq_out_ready = cur_load;

  generate
    for (eng = 0; eng < ENG; eng = eng + 1) begin : g_dat
      assign bdat_ready[eng] = merge_cur_valid && chunk_load && (merge_cur_eng == eng);
    end
  endgenerate

  // word bytes before the header is added
  wire [BYTES_W-1:0] word_bytes = word_last ? merge_cur_lastn : WORD_FULL;
  wire [ CLEN_W-1:0] clen_next = merge_clen_acc + {{(CLEN_W - HSIZE_W) {1'b0}}, hq_hsize};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_cur_valid      <= 1'b0;
      merge_cur_first      <= 1'b0;
      merge_clen_acc       <= {CLEN_W{1'b0}};
      merge_chunk_valid_s1 <= 1'b0;
      taken                <= 1'b0;
    end else begin
      taken <= blk_end;

      if (cur_load) begin
        merge_cur_first <= 1'b1;
      end else if (word_take) begin
        merge_cur_first <= 1'b0;
      end

      if (cur_load) begin
        merge_cur_valid <= 1'b1;
        merge_clen_acc  <= hq_obj_last ? {CLEN_W{1'b0}} : clen_next;
      end else if (blk_end) begin
        merge_cur_valid <= 1'b0;
      end

      if (word_take) begin
        merge_chunk_valid_s1 <= 1'b1;
      end else if (pack_accept) begin
        merge_chunk_valid_s1 <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (cur_load) begin
      merge_cur_eng      <= hq_out_data[HQ_ENG_LO+:ENG_W];
      merge_cur_job      <= hq_out_data[HQ_JOB_LO+:JOB_W];
      merge_cur_obj_last <= hq_obj_last;
      merge_cur_hdr      <= hq_out_data[HQ_HDR_LO+:HDR_W];
      merge_cur_lastn    <= hq_out_data[HQ_LASTN_LO+:BYTES_W];
      merge_cur_clen     <= clen_next;
    end

    if (word_take) begin
      merge_chunk_data_s1 <= merge_cur_first ? {word_in, merge_cur_hdr} : {{HDR_W{1'b0}}, word_in};
      merge_chunk_bytes_s1 <= {1'b0, word_bytes} + (merge_cur_first ? HDR_BYTES : {CHUNK_CNT_W{1'b0}});
      merge_chunk_end_s1 <= word_last && merge_cur_obj_last;
      merge_chunk_job_s1 <= merge_cur_job;
      merge_chunk_clen_s1 <= merge_cur_clen;
    end
  end

  // packer: a residue of up to 39 bytes, each chunk lands right behind it
  reg  [CHUNK_W-1:0] merge_res;
  reg  [BYTES_W-1:0] merge_res_bytes;
  reg  [BYTES_W-1:0] merge_res_need;
  reg                merge_res_end;
  reg  [  JOB_W-1:0] merge_res_job;
  reg  [ CLEN_W-1:0] merge_res_clen;

  wire               oq_in_ready;
  wire               res_over = merge_res_bytes[SHIFT_W];
  wire               res_drain = merge_res_end || res_over;
  wire [SHIFT_W-1:0] res_shift = merge_res_bytes[SHIFT_W-1:0];
  wire [ SPAN_W-1:0] chunk_span = {{(SPAN_W - CHUNK_W) {1'b0}}, merge_chunk_data_s1};
  wire [ SPAN_W-1:0] chunk_shifted = chunk_span << {res_shift, 3'b000};
  wire [ SPAN_W-1:0] res_keep_mask = ~({SPAN_W{1'b1}} << {res_shift, 3'b000});
  wire [ SPAN_W-1:0] res_span = {{(SPAN_W - CHUNK_W) {1'b0}}, merge_res};
  wire [ SPAN_W-1:0] joined = (res_span & res_keep_mask) | (chunk_shifted & ~res_keep_mask);
  // only read below a full word
  wire [BYTES_W-1:0] joined_bytes = {1'b0, res_shift} + merge_chunk_bytes_s1[BYTES_W-1:0];
  // the word is decided from the bytes still missing in it, a register of its own, which keeps the
  // wide fan-out of the shift amount off the push into the object fifo
  wire               joined_full = (merge_chunk_bytes_s1 >= {1'b0, merge_res_need});
  wire               joined_over = (merge_chunk_bytes_s1 > {1'b0, merge_res_need});
  wire [BYTES_W-1:0] joined_rest = merge_chunk_bytes_s1[BYTES_W-1:0] - merge_res_need;

  assign pack_accept = oq_in_ready && !res_drain;

  wire pack_chunk = pack_accept && merge_chunk_valid_s1;
  wire emit_drain = oq_in_ready && res_drain;
  wire emit_chunk = pack_chunk && (joined_full || merge_chunk_end_s1);
  wire oq_push = emit_drain || emit_chunk;

  // object fifo payload
  wire [DW-1:0] oq_data = res_drain ? merge_res[DW-1:0] : joined[DW-1:0];
  wire [  BYTES_W-1:0] oq_bytes = res_drain ? (res_over ? WORD_FULL : merge_res_bytes) :
                                  (joined_full ? WORD_FULL : joined_bytes[BYTES_W-1:0]);
  wire                 oq_last = res_drain ? (merge_res_end && (merge_res_bytes <= WORD_FULL)) :
                                  (merge_chunk_end_s1 && !joined_over);
  wire [JOB_W-1:0] oq_job = res_drain ? merge_res_job : merge_chunk_job_s1;
  wire [CLEN_W-1:0] oq_clen = res_drain ? merge_res_clen : merge_chunk_clen_s1;

  reg [BYTES_W-1:0] merge_res_next;

  always @(*) begin
    merge_res_next = merge_res_bytes;
    if (emit_drain) begin
      merge_res_next = res_over ? merge_res_bytes - WORD_FULL : {BYTES_W{1'b0}};
    end else if (pack_chunk) begin
      if (emit_chunk) begin
        merge_res_next = joined_over ? joined_rest : {BYTES_W{1'b0}};
      end else begin
        merge_res_next = joined_bytes[BYTES_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_res_bytes <= {BYTES_W{1'b0}};
      merge_res_need  <= WORD_FULL;
      merge_res_end   <= 1'b0;
    end else begin
      merge_res_bytes <= merge_res_next;
      merge_res_need  <= WORD_FULL - {1'b0, merge_res_next[SHIFT_W-1:0]};
      if (emit_drain) begin
        merge_res_end <= merge_res_end && (merge_res_bytes > WORD_FULL);
      end else if (pack_chunk && emit_chunk) begin
        merge_res_end <= merge_chunk_end_s1 && joined_over;
      end
    end
  end

  always @(posedge clk) begin
    if (emit_drain) begin
      merge_res <= {{DW{1'b0}}, merge_res[CHUNK_W-1:DW]};
    end else if (pack_chunk) begin
      merge_res      <= emit_chunk ? joined[DW+:CHUNK_W] : joined[CHUNK_W-1:0];
      merge_res_job  <= merge_chunk_job_s1;
      merge_res_clen <= merge_chunk_clen_s1;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // fill levels are not needed, the ready outputs cover them
  wire [1:0] oq_count;
  // verilator lint_on UNUSEDSIGNAL

  en_fifo #(
      .WIDTH(OQ_W),
      .DEPTH(2)
  ) u_obj_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (oq_push),
      .in_ready (oq_in_ready),
      .in_data  ({oq_data, oq_bytes, oq_last, oq_job, oq_clen}),
      .out_valid(obj_valid),
      .out_ready(obj_ready),
      .out_data ({obj_data, obj_bytes, obj_last, obj_job, obj_clen}),
      .count    (oq_count)
  );

endmodule
