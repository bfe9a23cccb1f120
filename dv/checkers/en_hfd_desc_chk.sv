module en_hfd_desc_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         ld_valid,
    input logic         ld_ready,
    input logic [255:0] ld_data,
    input logic         ld_last,
    input logic         chk_valid,
    input logic         pend_valid,
    input logic         pend_take,
    input logic [  3:0] pend_rej,
    input logic [  3:0] pend_empty
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_ld_hold :
  assert property (ld_valid && !ld_ready |=> ld_valid && $stable({ld_data, ld_last}))
  else $error("en_hfd_desc: load word changed while it waited");
  a_pend_hold :
  assert property (pend_valid && !pend_take |=> pend_valid)
  else $error("en_hfd_desc: descriptor dropped before it was taken");
  a_pend_rej :
  assert property (pend_valid |-> pend_rej <= 4'd6)
  else $error("en_hfd_desc: rej %0d before decoding", pend_rej);
  a_pend_empty :
  assert property (pend_valid |-> pend_empty == 4'd0 || pend_empty == 4'd7 || pend_empty == 4'd8)
  else $error("en_hfd_desc: stream kind %0d", pend_empty);

  // eight words per load, one check per load
  int words;
  int checks;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words  = 0;
      checks = 0;
    end else begin
      if (chk_valid) begin
        if (checks == 0) $error("en_hfd_desc: check without a load");
        checks--;
      end
      if (ld_valid && ld_ready) begin
        words++;
        if (ld_last) begin
          if (words != 8) $error("en_hfd_desc: load of %0d words", words);
          words = 0;
          checks++;
        end
      end
    end
  end

endmodule

bind en_hfd_desc en_hfd_desc_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ld_valid(ld_valid),
    .ld_ready(ld_ready),
    .ld_data(ld_data),
    .ld_last(ld_last),
    .chk_valid(chk_valid),
    .pend_valid(pend_valid),
    .pend_take(pend_take),
    .pend_rej(pend_rej),
    .pend_empty(pend_empty)
);
