module en_hfc_drain (
    input clk,
    input rst_n,

    // output order
    input            ticket_valid,
    output           ticket_ready,
    input            ticket_block,
    input            ticket_mig,
    input      [3:0] ticket_job,

    // next block to drain
    input         cmd_valid,
    output        cmd_ready,
    input         cmd_coded,
    input         cmd_buf,
    input         cmd_obj_last,
    input  [63:0] cmd_hdr,
    input  [16:0] cmd_got,
    input  [16:0] cmd_plen,

    // pass segments
    input          pass_valid,
    output         pass_ready,
    input  [255:0] pass_data,
    input  [  5:0] pass_bytes,
    input          pass_seg_end,
    input          pass_obj_last,

    // buffer reads
    output         rd_block,
    output         rd_out,
    output reg     rd_buf,
    output reg [10:0] rd_addr,
    input  [511:0] block_rdata,
    input  [511:0] out_rdata,
    input  [  1:0] out_full,
    input  [383:0] out_slen,
    output         free_block,
    output         free_out,

    // objects to en_stripe
    output         sobj_valid,
    input          sobj_ready,
    output [255:0] sobj_data,
    output [  5:0] sobj_bytes,
    output         sobj_last,
    output [  3:0] sobj_job,
    output [ 31:0] sobj_clen,
    output         smobj_valid,
    input          smobj_ready,
    output [255:0] smobj_data,
    output [  5:0] smobj_bytes,
    output         smobj_last,
    output [  3:0] smobj_job,
    output [ 31:0] smobj_clen,

    output busy
);

  // verilator lint_off UNUSEDPARAM
  // the shared constants file defines far more names than one unit uses
  `include "en_defs.vh"
  // verilator lint_on UNUSEDPARAM

  localparam integer JOB_W = EN_JOB_W;
  localparam integer LEN_W = EN_BHDR_SLEN_W;
  localparam integer CLEN_W = EN_LEN_W;
  localparam integer WORD_W = 256;
  localparam integer BYTES_W = 6;
  localparam integer ADDR_W = 11;
  localparam integer HDR_W = 8 * EN_HDR_BYTES;
  localparam integer HEAD_BYTES = EN_HDR_BYTES + EN_ARC_DESC_BYTES;
  localparam integer OUT_W = 1 + WORD_W + BYTES_W + 1 + JOB_W + CLEN_W;
  localparam [BYTES_W-1:0] WORD_FULL = 6'd32;
  localparam [BYTES_W-1:0] HDR_BYTES = EN_HDR_BYTES[BYTES_W-1:0];
  localparam [LEN_W-1:0] LEN_FULL = 17'd32;

  localparam [1:0] DR_IDLE = 2'd0;
  localparam [1:0] DR_PASS = 2'd1;
  localparam [1:0] DR_RAW = 2'd2;
  localparam [1:0] DR_CODED = 2'd3;

  reg  [        1:0] dr_state;
  reg                dr_hdr;
  reg                dr_mig;
  reg  [  JOB_W-1:0] dr_job;
  reg                dr_obj_last;
  reg  [  LEN_W-1:0] dr_left;
  reg  [  LEN_W-1:0] dr_seg_left;
  reg  [        3:0] dr_seg;
  reg  [  HDR_W-1:0] dr_hdr_word;
  reg                dr_rd_s1;
  reg                dr_rd_out_s1;
  reg                dr_rd_buf_s1;
  reg  [BYTES_W-1:0] dr_rd_bytes_s1;
  reg                dr_rd_last_s1;
  wire [        2:0] outq_count;

  // reads are issued only while the output queue has room for them
  wire               outq_room = ({1'b0, outq_count} + {3'd0, dr_rd_s1}) < 4'd4;
  wire [BYTES_W-1:0] dr_seg_cap = (dr_seg_left >= LEN_FULL) ? WORD_FULL : dr_seg_left[BYTES_W-1:0];
  wire               dr_seg_empty = (dr_seg_left == {LEN_W{1'b0}});
  wire               dr_final = (dr_left == {11'd0, dr_seg_cap});
  wire [      255:0] dr_slens = {64'd0, out_slen[192*rd_buf+:192]};
  wire [       15:0] dr_next_slen = dr_slens[16*dr_seg+:16];
  wire               raw_hdr_go = (dr_state == DR_RAW) && dr_hdr && outq_room && !dr_rd_s1;
  wire               raw_hdr_only = (dr_left == {LEN_W{1'b0}});
  wire               ticket_take = ticket_valid && ticket_ready;

  assign rd_block = (dr_state == DR_RAW) && !dr_hdr && !dr_seg_empty && outq_room;
  assign rd_out = (dr_state == DR_CODED) && out_full[rd_buf] && !dr_seg_empty && outq_room;
  assign ticket_ready = (dr_state == DR_IDLE) && ticket_valid && (!ticket_block || cmd_valid);
  assign cmd_ready = ticket_take && ticket_block;
  assign pass_ready = (dr_state == DR_PASS) && outq_room && !dr_rd_s1;
  assign free_block = (rd_block && dr_final) || (raw_hdr_go && raw_hdr_only);
  assign free_out = rd_out && dr_final;
  assign busy = (dr_state != DR_IDLE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dr_state    <= DR_IDLE;
      dr_hdr      <= 1'b0;
      dr_rd_s1    <= 1'b0;
      rd_buf      <= 1'b0;
      rd_addr     <= {ADDR_W{1'b0}};
      dr_seg      <= 4'd0;
      dr_seg_left <= {LEN_W{1'b0}};
      dr_left     <= {LEN_W{1'b0}};
    end else begin
      dr_rd_s1 <= rd_block || rd_out;
      case (dr_state)
        DR_IDLE: begin
          if (ticket_take) begin
            rd_addr <= {ADDR_W{1'b0}};
            dr_seg  <= 4'd0;
            if (!ticket_block) begin
              dr_state <= DR_PASS;
            end else if (cmd_coded) begin
              dr_state    <= DR_CODED;
              rd_buf      <= cmd_buf;
              dr_left     <= cmd_plen + EN_HDR_BYTES[LEN_W-1:0];
              dr_seg_left <= HEAD_BYTES[LEN_W-1:0];
            end else begin
              dr_state    <= DR_RAW;
              rd_buf      <= cmd_buf;
              dr_hdr      <= 1'b1;
              dr_left     <= cmd_got;
              dr_seg_left <= cmd_got;
            end
          end
        end
        DR_PASS: begin
          if (pass_valid && pass_ready && pass_seg_end) begin
            dr_state <= DR_IDLE;
          end
        end
        DR_RAW: begin
          if (raw_hdr_go) begin
            dr_hdr <= 1'b0;
            if (raw_hdr_only) begin
              dr_state <= DR_IDLE;
            end
          end else if (rd_block) begin
            rd_addr     <= rd_addr + 1'b1;
            dr_left     <= dr_left - {11'd0, dr_seg_cap};
            dr_seg_left <= dr_seg_left - {11'd0, dr_seg_cap};
            if (dr_final) begin
              dr_state <= DR_IDLE;
            end
          end
        end
        DR_CODED: begin
          if (rd_out) begin
            rd_addr     <= rd_addr + 1'b1;
            dr_left     <= dr_left - {11'd0, dr_seg_cap};
            dr_seg_left <= dr_seg_left - {11'd0, dr_seg_cap};
            if (dr_final) begin
              dr_state <= DR_IDLE;
            end
          end else if (dr_seg_empty) begin
            dr_seg      <= dr_seg + 4'd1;
            dr_seg_left <= {1'b0, dr_next_slen};
          end
        end
        default: dr_state <= DR_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (ticket_take) begin
      dr_mig      <= ticket_mig;
      dr_job      <= ticket_job;
      dr_obj_last <= cmd_obj_last;
      dr_hdr_word <= cmd_hdr;
    end
    if (rd_block || rd_out) begin
      dr_rd_out_s1   <= rd_out;
      dr_rd_buf_s1   <= rd_buf;
      dr_rd_bytes_s1 <= dr_seg_cap;
      dr_rd_last_s1  <= dr_final && dr_obj_last;
    end
  end

  // output words and clen
  reg                out_push;
  reg  [ WORD_W-1:0] out_data;
  reg  [BYTES_W-1:0] out_bytes;
  reg                out_last;
  reg  [ CLEN_W-1:0] clen_count;

  always @(*) begin
    out_push  = 1'b0;
    out_data  = {WORD_W{1'b0}};
    out_bytes = {BYTES_W{1'b0}};
    out_last  = 1'b0;
    if (dr_rd_s1) begin
      out_push  = 1'b1;
      out_data  = dr_rd_out_s1 ? out_rdata[WORD_W*dr_rd_buf_s1+:WORD_W] :
                                 block_rdata[WORD_W*dr_rd_buf_s1+:WORD_W];
      out_bytes = dr_rd_bytes_s1;
      out_last  = dr_rd_last_s1;
    end else if (raw_hdr_go) begin
      out_push  = 1'b1;
      out_data  = {{(WORD_W - HDR_W) {1'b0}}, dr_hdr_word};
      out_bytes = HDR_BYTES;
      out_last  = raw_hdr_only && dr_obj_last;
    end else if (pass_valid && pass_ready) begin
      out_push  = 1'b1;
      out_data  = pass_data;
      out_bytes = pass_bytes;
      out_last  = pass_obj_last;
    end
  end

  wire [CLEN_W-1:0] clen_next = clen_count + {{(CLEN_W - BYTES_W) {1'b0}}, out_bytes};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clen_count <= {CLEN_W{1'b0}};
    end else if (out_push) begin
      clen_count <= out_last ? {CLEN_W{1'b0}} : clen_next;
    end
  end

  // output queue, shared by both outputs because one object leaves at a time
  wire             outq_valid;
  wire             outq_ready;
  wire [OUT_W-1:0] outq_data;
  wire             outq_mig = outq_data[OUT_W-1];
  // verilator lint_off UNUSEDSIGNAL
  // the room check on every push covers the queue's ready
  wire             outq_in_ready;
  // verilator lint_on UNUSEDSIGNAL

  en_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(4)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push),
      .in_ready (outq_in_ready),
      .in_data  ({dr_mig, out_data, out_bytes, out_last, dr_job, clen_next}),
      .out_valid(outq_valid),
      .out_ready(outq_ready),
      .out_data (outq_data),
      .count    (outq_count)
  );

  assign outq_ready  = outq_valid && (outq_mig ? smobj_ready : sobj_ready);
  assign sobj_valid  = outq_valid && !outq_mig;
  assign smobj_valid = outq_valid && outq_mig;
  assign sobj_data   = outq_data[OUT_W-2-:WORD_W];
  assign smobj_data  = sobj_data;
  assign sobj_bytes  = outq_data[CLEN_W+JOB_W+1+:BYTES_W];
  assign smobj_bytes = sobj_bytes;
  assign sobj_last   = outq_data[CLEN_W+JOB_W];
  assign smobj_last  = sobj_last;
  assign sobj_job    = outq_data[CLEN_W+:JOB_W];
  assign smobj_job   = sobj_job;
  assign sobj_clen   = outq_data[CLEN_W-1:0];
  assign smobj_clen  = sobj_clen;

endmodule
