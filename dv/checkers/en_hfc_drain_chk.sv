module en_hfc_drain_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         ticket_valid,
    input logic         ticket_ready,
    input logic         ticket_block,
    input logic         cmd_valid,
    input logic         cmd_ready,
    input logic         cmd_coded,
    input logic         cmd_buf,
    input logic [ 16:0] cmd_got,
    input logic [ 16:0] cmd_plen,
    input logic         pass_valid,
    input logic         pass_ready,
    input logic         rd_block,
    input logic         rd_out,
    input logic         rd_buf,
    input logic [ 10:0] rd_addr,
    input logic [  1:0] out_full,
    input logic         free_block,
    input logic         free_out,
    input logic         sobj_valid,
    input logic         sobj_ready,
    input logic [255:0] sobj_data,
    input logic [  5:0] sobj_bytes,
    input logic         sobj_last,
    input logic [  3:0] sobj_job,
    input logic [ 31:0] sobj_clen,
    input logic         smobj_valid,
    input logic         smobj_ready,
    input logic [255:0] smobj_data,
    input logic [  5:0] smobj_bytes,
    input logic         smobj_last,
    input logic [  3:0] smobj_job,
    input logic [ 31:0] smobj_clen,
    input logic         busy
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // handshakes
  a_sobj_hold :
  assert property (sobj_valid && !sobj_ready |=> sobj_valid && $stable(
      {sobj_data, sobj_bytes, sobj_last, sobj_job, sobj_clen}
  ));
  a_smobj_hold :
  assert property (smobj_valid && !smobj_ready |=> smobj_valid && $stable(
      {smobj_data, smobj_bytes, smobj_last, smobj_job, smobj_clen}
  ));
  a_cmd_hold :
  assume property (cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      {cmd_coded, cmd_buf, cmd_got, cmd_plen}
  ));

  // a block ticket takes exactly one command, a pass ticket none
  a_cmd_with_ticket :
  assert property (cmd_ready |-> ticket_valid && ticket_ready && ticket_block);
  a_ticket_with_cmd :
  assert property (ticket_valid && ticket_ready && ticket_block |-> cmd_valid && cmd_ready);
  a_pass_busy :
  assert property (pass_ready |-> busy);

  // one buffer read at a time, within the buffer, from a coded block only once it is full
  a_one_read :
  assert property (!(rd_block && rd_out));
  a_read_range :
  assert property (rd_out |-> rd_addr <= 11'd2045);
  a_read_full :
  assert property (rd_out |-> out_full[rd_buf]);
  a_free_block :
  assert property (free_block |-> !rd_out);
  a_free_out :
  assert property (free_out |-> rd_out);

  // words of 1 to 32 bytes, clen equal to the bytes of the object
  a_one_output :
  assert property (!(sobj_valid && smobj_valid));
  a_bytes :
  assert property (sobj_valid || smobj_valid |-> (sobj_valid ? sobj_bytes : smobj_bytes) inside {[6'd1 : 6'd32]});

  int count;
  bit clen_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count   = 0;
      clen_ok = 1'b1;
    end else begin
      clen_ok = 1'b1;
      if (sobj_valid && sobj_ready || smobj_valid && smobj_ready) begin
        automatic bit m = smobj_valid;
        count += m ? smobj_bytes : sobj_bytes;
        if (m ? smobj_last : sobj_last) begin
          clen_ok = ((m ? smobj_clen : sobj_clen) == count);
          count   = 0;
        end
      end
    end
  end

  a_clen :
  assert property (clen_ok)
  else $error("en_hfc_drain: clen differs from the bytes emitted");

endmodule

bind en_hfc_drain en_hfc_drain_chk u_en_hfc_drain_chk (.*);
