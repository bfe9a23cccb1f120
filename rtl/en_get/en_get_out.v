module en_get_out (
    input  wire         clk,
    input  wire         rst_n,
    // jobs and the compressed stream from en_get_ctl
    input  wire         gjob_valid,
    output wire         gjob_ready,
    input  wire [  3:0] gjob_job,
    input  wire [ 63:0] gjob_sgl,
    input  wire [ 15:0] gjob_sglcnt,
    input  wire [ 31:0] gjob_len,
    input  wire         gstr_valid,
    output wire         gstr_ready,
    input  wire [255:0] gstr_data,
    input  wire [  5:0] gstr_bytes,
    input  wire         gstr_last,
    input  wire         gstr_bad,
    output wire         gend_valid,
    input  wire         gend_ready,
    output wire [  3:0] gend_job,
    output wire [  7:0] gend_status,
    // two decompressors, engine 0 in the low bits
    output wire [  1:0] lblk_valid,
    input  wire [  1:0] lblk_ready,
    output wire [ 33:0] lblk_clen,
    output wire [ 33:0] lblk_ulen,
    output wire [  1:0] ldin_valid,
    input  wire [  1:0] ldin_ready,
    output wire [511:0] ldin_data,
    output wire [ 11:0] ldin_bytes,
    output wire [  1:0] ldin_last,
    input  wire [  1:0] ldout_valid,
    output wire [  1:0] ldout_ready,
    input  wire [511:0] ldout_data,
    input  wire [ 11:0] ldout_bytes,
    input  wire [  1:0] ldout_last,
    input  wire [  5:0] ldout_err,
    // destination list, port 1 of the en_dma walker
    output wire         list_cmd_valid,
    input  wire         list_cmd_ready,
    output wire [ 63:0] list_cmd_addr,
    output wire [ 15:0] list_cmd_cnt,
    output wire [  3:0] list_cmd_job,
    input  wire         list_seg_valid,
    output wire         list_seg_ready,
    input  wire [ 63:0] list_seg_addr,
    input  wire [ 31:0] list_seg_len,
    input  wire         list_seg_last,
    // verilator lint_off UNUSEDSIGNAL
    // a failed list read ends the list early and marks the job, which the writer reports
    input  wire         list_seg_err,
    // verilator lint_on UNUSEDSIGNAL
    // destination writes, a write client of en_dma (write ID 3)
    output wire         dst_cmd_valid,
    input  wire         dst_cmd_ready,
    output wire [ 63:0] dst_cmd_addr,
    output wire [ 12:0] dst_cmd_len,
    output wire [  3:0] dst_cmd_job,
    output wire         dst_cmd_tagged,
    output wire         dst_dat_valid,
    input  wire         dst_dat_ready,
    output wire [255:0] dst_dat_data,
    output wire         dst_dat_last,
    input  wire         dst_done_valid,
    input  wire         dst_done_err,
    input  wire [ 15:0] job_err
);

  // verilator lint_off UNUSEDPARAM
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer ORDER_W = 2 + 17 + 32 + 1 + 1;
  localparam integer RAW_W = 256 + 6 + 1;

  // job copies for the list, the writer and the parser
  wire ljob_in_ready;
  wire wjob_in_ready;
  wire pjob_in_ready;
  wire gjob_take = gjob_valid && gjob_ready;

  assign gjob_ready = ljob_in_ready && wjob_in_ready && pjob_in_ready;

  wire        ljob_valid;
  wire        ljob_ready;
  wire [ 3:0] ljob_job;
  wire [63:0] ljob_sgl;
  wire [15:0] ljob_sglcnt;
  wire        wjob_valid;
  wire        wjob_ready;
  wire [ 3:0] wjob_job;
  wire [31:0] wjob_len;
  wire        pjob_valid;
  wire        pjob_ready;
  wire [31:0] pjob_len;
  // verilator lint_off UNUSEDSIGNAL
  wire [ 1:0] ljob_count;
  wire [ 1:0] wjob_count;
  wire [ 1:0] pjob_count;
  // verilator lint_on UNUSEDSIGNAL

  en_fifo #(
      .WIDTH(84),
      .DEPTH(2)
  ) u_ljob (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (gjob_take),
      .in_ready (ljob_in_ready),
      .in_data  ({gjob_job, gjob_sgl, gjob_sglcnt}),
      .out_valid(ljob_valid),
      .out_ready(ljob_ready),
      .out_data ({ljob_job, ljob_sgl, ljob_sglcnt}),
      .count    (ljob_count)
  );

  en_fifo #(
      .WIDTH(36),
      .DEPTH(2)
  ) u_wjob (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (gjob_take),
      .in_ready (wjob_in_ready),
      .in_data  ({gjob_job, gjob_len}),
      .out_valid(wjob_valid),
      .out_ready(wjob_ready),
      .out_data ({wjob_job, wjob_len}),
      .count    (wjob_count)
  );

  en_fifo #(
      .WIDTH(32),
      .DEPTH(2)
  ) u_pjob (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (gjob_take),
      .in_ready (pjob_in_ready),
      .in_data  (gjob_len),
      .out_valid(pjob_valid),
      .out_ready(pjob_ready),
      .out_data (pjob_len),
      .count    (pjob_count)
  );

  // the parser's ready depends on the word's byte count, so the stream enters through a slice
  wire         str_valid;
  wire         str_ready;
  wire [255:0] str_data;
  wire [  5:0] str_bytes;
  wire         str_last;
  wire         str_bad;

  en_pipe #(
      .WIDTH(264)
  ) u_str_pipe (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (gstr_valid),
      .in_ready (gstr_ready),
      .in_data  ({gstr_data, gstr_bytes, gstr_last, gstr_bad}),
      .out_valid(str_valid),
      .out_ready(str_ready),
      .out_data ({str_data, str_bytes, str_last, str_bad})
  );

  // block parsing and dispatch
  wire         raw_in_valid;
  wire         raw_in_ready;
  wire [255:0] raw_in_data;
  wire [  5:0] raw_in_bytes;
  wire         raw_in_last;
  wire         ord_in_valid;
  wire         ord_in_ready;
  wire [  1:0] ord_in_src;
  wire [ 16:0] ord_in_ulen;
  wire [ 31:0] ord_in_crc;
  wire         ord_in_end;
  wire         ord_in_bad;

  en_get_out_parse u_parse (
      .clk       (clk),
      .rst_n     (rst_n),
      .pjob_valid(pjob_valid),
      .pjob_ready(pjob_ready),
      .pjob_len  (pjob_len),
      .gstr_valid(str_valid),
      .gstr_ready(str_ready),
      .gstr_data (str_data),
      .gstr_bytes(str_bytes),
      .gstr_last (str_last),
      .gstr_bad  (str_bad),
      .lblk_valid(lblk_valid),
      .lblk_ready(lblk_ready),
      .lblk_clen (lblk_clen),
      .lblk_ulen (lblk_ulen),
      .ldin_valid(ldin_valid),
      .ldin_ready(ldin_ready),
      .ldin_data (ldin_data),
      .ldin_bytes(ldin_bytes),
      .ldin_last (ldin_last),
      .raw_valid (raw_in_valid),
      .raw_ready (raw_in_ready),
      .raw_data  (raw_in_data),
      .raw_bytes (raw_in_bytes),
      .raw_last  (raw_in_last),
      .ord_valid (ord_in_valid),
      .ord_ready (ord_in_ready),
      .ord_src   (ord_in_src),
      .ord_ulen  (ord_in_ulen),
      .ord_crc   (ord_in_crc),
      .ord_end   (ord_in_end),
      .ord_bad   (ord_in_bad)
  );

  // blocks in flight and raw payloads waiting for their turn
  wire         ord_valid;
  wire         ord_ready;
  wire [  1:0] ord_src;
  wire [ 16:0] ord_ulen;
  wire [ 31:0] ord_crc;
  wire         ord_end;
  wire         ord_bad;
  wire         raw_valid;
  wire         raw_ready;
  wire [255:0] raw_data;
  wire [  5:0] raw_bytes;
  wire         raw_last;
  // verilator lint_off UNUSEDSIGNAL
  wire [  3:0] ord_count;
  wire [  3:0] raw_count;
  // verilator lint_on UNUSEDSIGNAL

  en_fifo #(
      .WIDTH(ORDER_W),
      .DEPTH(8)
  ) u_order_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ord_in_valid),
      .in_ready (ord_in_ready),
      .in_data  ({ord_in_src, ord_in_ulen, ord_in_crc, ord_in_end, ord_in_bad}),
      .out_valid(ord_valid),
      .out_ready(ord_ready),
      .out_data ({ord_src, ord_ulen, ord_crc, ord_end, ord_bad}),
      .count    (ord_count)
  );

  en_fifo #(
      .WIDTH(RAW_W),
      .DEPTH(8)
  ) u_raw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (raw_in_valid),
      .in_ready (raw_in_ready),
      .in_data  ({raw_in_data, raw_in_bytes, raw_in_last}),
      .out_valid(raw_valid),
      .out_ready(raw_ready),
      .out_data ({raw_data, raw_bytes, raw_last}),
      .count    (raw_count)
  );

  // order restore and block checks
  wire         obj_valid;
  wire         obj_ready;
  wire [255:0] obj_data;
  wire [  5:0] obj_bytes;
  wire         obj_last;
  wire         sts_in_valid;
  wire         sts_in_ready;
  wire         sts_in_bad;

  en_get_out_order u_order (
      .clk        (clk),
      .rst_n      (rst_n),
      .ord_valid  (ord_valid),
      .ord_ready  (ord_ready),
      .ord_src    (ord_src),
      .ord_ulen   (ord_ulen),
      .ord_crc    (ord_crc),
      .ord_end    (ord_end),
      .ord_bad    (ord_bad),
      .ldout_valid(ldout_valid),
      .ldout_ready(ldout_ready),
      .ldout_data (ldout_data),
      .ldout_bytes(ldout_bytes),
      .ldout_last (ldout_last),
      .ldout_err  (ldout_err),
      .raw_valid  (raw_valid),
      .raw_ready  (raw_ready),
      .raw_data   (raw_data),
      .raw_bytes  (raw_bytes),
      .raw_last   (raw_last),
      .out_valid  (obj_valid),
      .out_ready  (obj_ready),
      .out_data   (obj_data),
      .out_bytes  (obj_bytes),
      .out_last   (obj_last),
      .sts_valid  (sts_in_valid),
      .sts_ready  (sts_in_ready),
      .sts_bad    (sts_in_bad)
  );

  // job status waits here for the job's writes
  wire       sts_valid;
  wire       sts_ready;
  wire       sts_bad;
  // verilator lint_off UNUSEDSIGNAL
  wire [2:0] sts_count;
  // verilator lint_on UNUSEDSIGNAL

  en_fifo #(
      .WIDTH(1),
      .DEPTH(4)
  ) u_sts_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sts_in_valid),
      .in_ready (sts_in_ready),
      .in_data  (sts_in_bad),
      .out_valid(sts_valid),
      .out_ready(sts_ready),
      .out_data (sts_bad),
      .count    (sts_count)
  );

  // destination list, walked by en_dma
  assign list_cmd_valid = ljob_valid;
  assign ljob_ready     = list_cmd_ready;
  assign list_cmd_addr  = ljob_sgl;
  assign list_cmd_cnt   = ljob_sglcnt;
  assign list_cmd_job   = ljob_job;

  // destination writes and job ends
  en_get_out_wr u_wr (
      .clk           (clk),
      .rst_n         (rst_n),
      .wjob_valid    (wjob_valid),
      .wjob_ready    (wjob_ready),
      .wjob_job      (wjob_job),
      .wjob_len      (wjob_len),
      .seg_valid     (list_seg_valid),
      .seg_ready     (list_seg_ready),
      .seg_addr      (list_seg_addr),
      .seg_len       (list_seg_len),
      .seg_last      (list_seg_last),
      .obj_valid     (obj_valid),
      .obj_ready     (obj_ready),
      .obj_data      (obj_data),
      .obj_bytes     (obj_bytes),
      .obj_last      (obj_last),
      .sts_valid     (sts_valid),
      .sts_ready     (sts_ready),
      .sts_bad       (sts_bad),
      .dst_cmd_valid (dst_cmd_valid),
      .dst_cmd_ready (dst_cmd_ready),
      .dst_cmd_addr  (dst_cmd_addr),
      .dst_cmd_len   (dst_cmd_len),
      .dst_cmd_job   (dst_cmd_job),
      .dst_cmd_tagged(dst_cmd_tagged),
      .dst_dat_valid (dst_dat_valid),
      .dst_dat_ready (dst_dat_ready),
      .dst_dat_data  (dst_dat_data),
      .dst_dat_last  (dst_dat_last),
      .dst_done_valid(dst_done_valid),
      .dst_done_err  (dst_done_err),
      .job_err       (job_err),
      .gend_valid    (gend_valid),
      .gend_ready    (gend_ready),
      .gend_job      (gend_job),
      .gend_status   (gend_status)
  );

endmodule
