module en_split_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         splan_valid,
    input logic         splan_ready,
    input logic [  3:0] splan_job,
    input logic [ 31:0] splan_len,
    input logic [ 63:0] splan_sgl,
    input logic [ 15:0] splan_sglcnt,
    input logic         sgl_cmd_valid,
    input logic         sgl_cmd_ready,
    input logic [ 63:0] sgl_cmd_addr,
    input logic [ 15:0] sgl_cmd_cnt,
    input logic [  3:0] sgl_cmd_job,
    input logic         sgl_seg_valid,
    input logic         sgl_seg_ready,
    input logic [ 63:0] sgl_seg_addr,
    input logic [ 31:0] sgl_seg_len,
    input logic         sgl_seg_last,
    input logic         sgl_seg_err,
    input logic [  3:0] blk_valid,
    input logic [  3:0] blk_ready,
    input logic [ 15:0] blk_job,
    input logic [ 11:0] blk_tag,
    input logic [ 67:0] blk_len,
    input logic [  3:0] rd_cmd_valid,
    input logic [  3:0] rd_cmd_ready,
    input logic [255:0] rd_cmd_addr,
    input logic [ 95:0] rd_cmd_len,
    input logic [ 15:0] rd_cmd_job,
    input logic [  3:0] rd_cmd_tagged,
    input logic [  3:0] rd_cmd_eop,
    input logic         disp_valid,
    input logic         disp_ready,
    input logic [  1:0] disp_eng,
    input logic [  3:0] disp_job,
    input logic [  2:0] disp_tag,
    input logic         disp_last,
    input logic         taken,
    input logic         split_short_valid,
    input logic [  3:0] split_short_job
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // handshakes
  a_splan_hold :
  assert property (splan_valid && !splan_ready |=> splan_valid && $stable(
      {splan_job, splan_len, splan_sgl, splan_sglcnt}
  ));
  a_sgl_cmd_hold :
  assert property (sgl_cmd_valid && !sgl_cmd_ready |=> sgl_cmd_valid && $stable(
      {sgl_cmd_addr, sgl_cmd_cnt, sgl_cmd_job}
  ));
  a_sgl_seg_hold :
  assert property (sgl_seg_valid && !sgl_seg_ready |=> sgl_seg_valid && $stable(
      {sgl_seg_addr, sgl_seg_len, sgl_seg_last, sgl_seg_err}
  ));
  a_disp_hold :
  assert property (disp_valid && !disp_ready |=> disp_valid && $stable(
      {disp_eng, disp_job, disp_tag, disp_last}
  ));

  for (genvar e = 0; e < 4; e++) begin : g_eng
    a_rd_hold :
    assert property (rd_cmd_valid[e] && !rd_cmd_ready[e] |=> rd_cmd_valid[e] && $stable(
        {rd_cmd_addr[64*e+:64], rd_cmd_len[24*e+:24], rd_cmd_job[4*e+:4], rd_cmd_eop[e]}
    ));
    a_rd_len :
    assert property (rd_cmd_valid[e] |-> rd_cmd_len[24*e+:24] >= 24'd1 && rd_cmd_len[24*e+:24] <= 24'd65536);
    a_rd_tagged :
    assert property (rd_cmd_valid[e] |-> rd_cmd_tagged[e]);
    // a block is offered only to a compressor that can take it
    a_blk_ready :
    assert property (blk_valid[e] |-> blk_ready[e]);
    a_blk_len :
    assert property (blk_valid[e] |-> blk_len[17*e+:17] >= 17'd1 && blk_len[17*e+:17] <= 17'd65536);
  end

  a_blk_one :
  assert property ($onehot0(blk_valid));

  // blocks in flight, and the commands of each block add up to its length
  int          inflight;
  int unsigned eng_left     [4] [$];
  int unsigned eng_sum      [4];
  int          disp_pending;
  bit          inflight_ok;
  bit          taken_ok;
  bit          cmd_ok;
  bit          disp_ok;
  int          disp_eng_q   [$];
  int          blk_eng_q    [$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight    = 0;
      inflight_ok = 1'b1;
      taken_ok    = 1'b1;
      cmd_ok      = 1'b1;
      disp_ok     = 1'b1;
      blk_eng_q.delete();
      for (int e = 0; e < 4; e++) begin
        eng_left[e].delete();
        eng_sum[e] = 0;
      end
    end else begin
      taken_ok = !(taken && inflight == 0);
      if (taken) inflight--;
      for (int e = 0; e < 4; e++) begin
        if (blk_valid[e] && blk_ready[e]) begin
          eng_left[e].push_back(blk_len[17*e+:17]);
          blk_eng_q.push_back(e);
          inflight++;
        end
      end
      inflight_ok = (inflight <= 8);

      cmd_ok = 1'b1;
      for (int e = 0; e < 4; e++) begin
        if (rd_cmd_valid[e] && rd_cmd_ready[e]) begin
          if (eng_left[e].size() == 0) begin
            cmd_ok = 1'b0;
          end else begin
            eng_sum[e] += rd_cmd_len[24*e+:24];
            if (rd_cmd_eop[e] != (eng_sum[e] == eng_left[e][0]) || eng_sum[e] > eng_left[e][0])
              cmd_ok = 1'b0;
            if (rd_cmd_eop[e]) begin
              void'(eng_left[e].pop_front());
              eng_sum[e] = 0;
            end
          end
        end
      end

      disp_ok = 1'b1;
      if (disp_valid && disp_ready) begin
        if (blk_eng_q.size() == 0 || blk_eng_q[0] != disp_eng) disp_ok = 1'b0;
        if (blk_eng_q.size() != 0) void'(blk_eng_q.pop_front());
      end
    end
  end

  // at most eight blocks dispatched and not taken
  a_inflight :
  assert property (inflight_ok);
  a_taken :
  assert property (taken_ok);
  // every command belongs to a block of its compressor and eop ends exactly at the block length
  a_cmd_block :
  assert property (cmd_ok);
  // dispatch entries name the compressors in the order the blocks went out
  a_disp_order :
  assert property (disp_ok);

endmodule

bind en_split en_split_chk u_en_split_chk (.*);
