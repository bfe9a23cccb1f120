module en_get_out_chk (
    input logic clk,
    input logic rst_n,
    input logic gend_valid,
    input logic gend_ready,
    input logic [3:0] gend_job,
    input logic [7:0] gend_status,
    input logic [1:0] lblk_valid,
    input logic [1:0] lblk_ready,
    input logic [33:0] lblk_clen,
    input logic [33:0] lblk_ulen,
    input logic [1:0] ldin_valid,
    input logic [1:0] ldin_ready,
    input logic [511:0] ldin_data,
    input logic [11:0] ldin_bytes,
    input logic [1:0] ldin_last,
    input logic [1:0] ldout_ready,
    input logic list_cmd_valid,
    input logic list_cmd_ready,
    input logic [63:0] list_cmd_addr,
    input logic [15:0] list_cmd_cnt,
    input logic [3:0] list_cmd_job,
    input logic dst_cmd_valid,
    input logic dst_cmd_ready,
    input logic [63:0] dst_cmd_addr,
    input logic [12:0] dst_cmd_len,
    input logic [3:0] dst_cmd_job,
    input logic dst_dat_valid,
    input logic dst_dat_ready,
    input logic [255:0] dst_dat_data,
    input logic dst_dat_last,
    input logic dst_done_valid,
    input logic done_room,
    input logic ord_valid,
    input logic ord_end,
    input logic [1:0] ord_src,
    input logic [1:0] buf_empty
);

  `include "en_defs.vh"

  // payloads hold while valid waits for ready
  a_gend_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      gend_valid && !gend_ready |=> gend_valid && $stable(gend_job) && $stable(gend_status))
  else $error("en_get_out: gend dropped or changed before it was taken");

  a_list_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      list_cmd_valid && !list_cmd_ready |=>
      list_cmd_valid && $stable(list_cmd_addr) && $stable(list_cmd_cnt) && $stable(list_cmd_job))
  else $error("en_get_out: list command dropped or changed before it was taken");

  a_dst_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dst_cmd_valid && !dst_cmd_ready |=>
      dst_cmd_valid && $stable(dst_cmd_addr) && $stable(dst_cmd_len) && $stable(dst_cmd_job))
  else $error("en_get_out: write command dropped or changed before it was taken");

  a_dst_dat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dst_dat_valid && !dst_dat_ready |=>
      dst_dat_valid && $stable(dst_dat_data) && $stable(dst_dat_last))
  else $error("en_get_out: write data dropped or changed before it was taken");

  for (genvar e = 0; e < 2; e++) begin : g_engine
    a_lblk_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        lblk_valid[e] && !lblk_ready[e] |=>
        lblk_valid[e] && $stable(lblk_clen[e*17+:17]) && $stable(lblk_ulen[e*17+:17]))
    else $error("en_get_out: block for engine %0d dropped or changed before it was taken", e);

    a_ldin_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        ldin_valid[e] && !ldin_ready[e] |=>
        ldin_valid[e] && $stable(ldin_data[e*256+:256]) && $stable(ldin_bytes[e*6+:6]) &&
        $stable(ldin_last[e]))
    else $error("en_get_out: payload word for engine %0d dropped or changed", e);

    // a compressed block is shorter than its block, and every word but the last is full
    a_lblk_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        lblk_valid[e] |-> lblk_clen[e*17+:17] != 17'd0 &&
        lblk_clen[e*17+:17] < lblk_ulen[e*17+:17] && lblk_ulen[e*17+:17] <= 17'd65536)
    else $error("en_get_out: engine %0d block clen %0d ulen %0d", e, lblk_clen[e*17+:17],
                lblk_ulen[e*17+:17]);

    a_ldin_bytes :
    assert property (@(posedge clk) disable iff (!rst_n)
        ldin_valid[e] |-> (ldin_last[e] ? ldin_bytes[e*6+:6] != 6'd0 && ldin_bytes[e*6+:6] <= 6'd32
        : ldin_bytes[e*6+:6] == 6'd32))
    else $error("en_get_out: engine %0d payload word of %0d bytes", e, ldin_bytes[e*6+:6]);

    // only the engine holding the oldest block in flight may drain
    a_drain_oldest :
    assert property (@(posedge clk) disable iff (!rst_n)
        ldout_ready[e] |-> ord_valid && !ord_end && ord_src == e[1:0])
    else $error("en_get_out: engine %0d drained while it does not hold the oldest block", e);
  end

  // an idle engine has taken its whole payload, so its buffer starts every block empty
  for (genvar e = 0; e < 2; e++) begin : g_buf
    a_buf_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
        lblk_valid[e] && lblk_ready[e] |-> buf_empty[e])
    else $error("en_get_out: payload buffer %0d not empty at a new block", e);
  end

  a_one_block :
  assert property (@(posedge clk) disable iff (!rst_n) !(lblk_valid[0] && lblk_valid[1]))
  else $error("en_get_out: a block offered to both engines");

  a_one_drain :
  assert property (@(posedge clk) disable iff (!rst_n) !(ldout_ready[0] && ldout_ready[1]))
  else $error("en_get_out: both engines drained at once");

  // write client rules of en_dma
  a_dst_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      dst_cmd_valid |-> dst_cmd_len != 13'd0 && dst_cmd_len <= 13'd4096 &&
      (dst_cmd_len > 13'd32 ? dst_cmd_addr[5:0] == 6'd0 :
      {1'b0, dst_cmd_addr[5:0]} + dst_cmd_len[6:0] <= 7'd64))
  else $error("en_get_out: write command of %0d bytes at %h", dst_cmd_len, dst_cmd_addr);

  a_status_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      gend_valid |-> gend_status == EN_ST_OK || gend_status == EN_ST_DATA_CORRUPT ||
      gend_status == EN_ST_DMA_ERROR)
  else $error("en_get_out: job end with status %0d", gend_status);

  // pulses always find room
  a_done_room :
  assert property (@(posedge clk) disable iff (!rst_n) dst_done_valid |-> done_room)
  else $error("en_get_out: write done with the done queue full");

endmodule

bind en_get_out en_get_out_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .gend_valid    (gend_valid),
    .gend_ready    (gend_ready),
    .gend_job      (gend_job),
    .gend_status   (gend_status),
    .lblk_valid    (lblk_valid),
    .lblk_ready    (lblk_ready),
    .lblk_clen     (lblk_clen),
    .lblk_ulen     (lblk_ulen),
    .ldin_valid    (ldin_valid),
    .ldin_ready    (ldin_ready),
    .ldin_data     (ldin_data),
    .ldin_bytes    (ldin_bytes),
    .ldin_last     (ldin_last),
    .ldout_ready   (ldout_ready),
    .list_cmd_valid(list_cmd_valid),
    .list_cmd_ready(list_cmd_ready),
    .list_cmd_addr (list_cmd_addr),
    .list_cmd_cnt  (list_cmd_cnt),
    .list_cmd_job  (list_cmd_job),
    .dst_cmd_valid (dst_cmd_valid),
    .dst_cmd_ready (dst_cmd_ready),
    .dst_cmd_addr  (dst_cmd_addr),
    .dst_cmd_len   (dst_cmd_len),
    .dst_cmd_job   (dst_cmd_job),
    .dst_dat_valid (dst_dat_valid),
    .dst_dat_ready (dst_dat_ready),
    .dst_dat_data  (dst_dat_data),
    .dst_dat_last  (dst_dat_last),
    .dst_done_valid(dst_done_valid),
    .done_room     (u_wr.done_in_ready),
    .ord_valid     (ord_valid),
    .ord_end       (ord_end),
    .ord_src       (ord_src),
    .buf_empty     ({
      u_parse.g_buf[1].u_buf.held == 0 && !u_parse.g_buf[1].u_buf.wr_pending &&
          !u_parse.g_buf[1].u_buf.rd_inflight && u_parse.g_buf[1].u_buf.rd_rows == 0,
      u_parse.g_buf[0].u_buf.held == 0 && !u_parse.g_buf[0].u_buf.wr_pending &&
          !u_parse.g_buf[0].u_buf.rd_inflight && u_parse.g_buf[0].u_buf.rd_rows == 0
    })
);
