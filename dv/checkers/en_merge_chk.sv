module en_merge_chk (
    input logic          clk,
    input logic          rst_n,
    input logic          disp_valid,
    input logic          disp_ready,
    input logic [   1:0] disp_eng,
    input logic [   3:0] disp_job,
    input logic [   2:0] disp_tag,
    input logic          disp_last,
    input logic          taken,
    input logic [   3:0] binfo_valid,
    input logic [   3:0] binfo_ready,
    input logic [  15:0] binfo_job,
    input logic [  11:0] binfo_tag,
    input logic [  67:0] binfo_slen,
    input logic [   3:0] binfo_raw,
    input logic [ 127:0] binfo_crc,
    input logic [   3:0] bdat_valid,
    input logic [   3:0] bdat_ready,
    input logic [1023:0] bdat_data,
    input logic [   3:0] bdat_last,
    input logic          obj_valid,
    input logic          obj_ready,
    input logic [ 255:0] obj_data,
    input logic [   5:0] obj_bytes,
    input logic          obj_last,
    input logic [   3:0] obj_job,
    input logic [  31:0] obj_clen,
    input logic          merge_order_err
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // handshakes
  a_obj_hold :
  assert property (obj_valid && !obj_ready |=> obj_valid);
  a_obj_stable :
  assert property (obj_valid && !obj_ready |=> $stable(
      {obj_data, obj_bytes, obj_last, obj_job, obj_clen}
  ));
  a_disp_hold :
  assert property (disp_valid && !disp_ready |=> disp_valid && $stable(
      {disp_eng, disp_job, disp_tag, disp_last}
  ));

  for (genvar e = 0; e < 4; e++) begin : g_eng
    a_binfo_hold :
    assert property (binfo_valid[e] && !binfo_ready[e] |=> binfo_valid[e] && $stable(
        {binfo_job[4*e+:4], binfo_tag[3*e+:3], binfo_slen[17*e+:17], binfo_raw[e], binfo_crc[32*e+:32]}
    ));
    a_bdat_hold :
    assert property (bdat_valid[e] && !bdat_ready[e] |=> bdat_valid[e] && $stable(
        {bdat_data[256*e+:256], bdat_last[e]}
    ));
    // a block's info is taken only with its dispatch entry
    a_binfo_with_disp :
    assert property (binfo_valid[e] && binfo_ready[e] |-> disp_valid && disp_ready && disp_eng == e);
  end

  a_binfo_one :
  assert property ($onehot0(binfo_valid & binfo_ready));
  a_bdat_one :
  assert property ($onehot0(bdat_valid & bdat_ready));
  a_disp_with_binfo :
  assert property (disp_valid && disp_ready |-> (binfo_valid & binfo_ready) != 4'd0);
  a_obj_bytes :
  assert property (obj_valid |-> obj_bytes >= 6'd1 && obj_bytes <= 6'd32 && (obj_last || obj_bytes == 6'd32));
  // job and tag of every block match its dispatch entry
  a_order :
  assert property (!merge_order_err);

  // expected stream, built in dispatch order
  typedef struct {
    int          eng;
    int          slen;
    logic [63:0] hdr;
    bit          last;
  } block_t;

  block_t       headed         [$];
  byte unsigned stream         [$];
  int           block_words;
  int           obj_clen_model;
  int           obj_clens      [$];
  int           pending_taken;
  int           out_pos;
  bit           obj_ok;
  bit           bdat_ok;
  bit           taken_ok;
  string        why;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      headed.delete();
      stream.delete();
      obj_clens.delete();
      block_words    = 0;
      obj_clen_model = 0;
      pending_taken  = 0;
      out_pos        = 0;
      obj_ok         = 1'b1;
      bdat_ok        = 1'b1;
      taken_ok       = 1'b1;
    end else begin
      if (disp_valid && disp_ready) begin
        automatic int e = disp_eng;
        automatic block_t b;
        b.eng  = e;
        b.slen = binfo_slen[17*e+:17];
        b.hdr  = {binfo_crc[32*e+:32], binfo_raw[e], 14'd0, binfo_slen[17*e+:17]};
        b.last = disp_last;
        headed.push_back(b);
      end

      taken_ok = (pending_taken == 0) ? !taken : 1'b1;
      if (taken) pending_taken--;

      bdat_ok = 1'b1;
      for (int e = 0; e < 4; e++) begin
        if (bdat_valid[e] && bdat_ready[e]) begin
          automatic int words = (headed.size() != 0) ? (headed[0].slen + 31) / 32 : 0;
          if (headed.size() == 0 || headed[0].eng != e) begin
            bdat_ok = 1'b0;
          end else begin
            automatic int base = 32 * block_words;
            if (block_words == 0) begin
              for (int i = 0; i < 8; i++) stream.push_back(headed[0].hdr[8*i+:8]);
            end
            for (int i = 0; i < 32 && base + i < headed[0].slen; i++) begin
              stream.push_back(bdat_data[256*e+8*i+:8]);
            end
            block_words++;
            if (bdat_last[e] != (block_words == words)) bdat_ok = 1'b0;
            if (bdat_last[e]) begin
              obj_clen_model += 8 + headed[0].slen;
              if (headed[0].last) begin
                obj_clens.push_back(obj_clen_model);
                obj_clen_model = 0;
              end
              void'(headed.pop_front());
              block_words = 0;
              pending_taken++;
            end
          end
        end
      end

      obj_ok = 1'b1;
      why = "";
      if (obj_valid && obj_ready) begin
        if (stream.size() < obj_bytes) begin
          obj_ok = 1'b0;
          why = "bytes not yet received";
        end else begin
          for (int i = 0; i < obj_bytes; i++) begin
            if (obj_data[8*i+:8] != stream[0]) begin
              obj_ok = 1'b0;
              $sformat(why, "byte %0d of the object differs", out_pos + i);
            end
            void'(stream.pop_front());
          end
          out_pos += obj_bytes;
          if (obj_last) begin
            if (obj_clens.size() == 0 || obj_clens[0] != out_pos || obj_clen != out_pos) begin
              obj_ok = 1'b0;
              why = "object end or clen";
            end
            if (obj_clens.size() != 0) void'(obj_clens.pop_front());
            out_pos = 0;
          end else if (obj_clens.size() != 0 && out_pos >= obj_clens[0]) begin
            obj_ok = 1'b0;
            why = "object end without last";
          end
        end
      end
    end
  end

  // every block of every object is delivered once and in dispatch order
  a_bdat_order :
  assert property (bdat_ok);
  a_taken :
  assert property (taken_ok);
  a_obj_stream :
  assert property (obj_ok)
  else $error("en_merge object stream: %s", why);

endmodule

bind en_merge en_merge_chk u_en_merge_chk (.*);
