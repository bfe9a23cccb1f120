module en_hfc_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         pin_valid,
    input logic         pin_ready,
    input logic         pin_mig,
    input logic         pin_fmt,
    input logic         pout_valid,
    input logic         pout_ready,
    input logic [  3:0] pout_job,
    input logic         pout_mig,
    input logic         pout_fmt,
    input logic         obj_valid,
    input logic         obj_ready,
    input logic [255:0] obj_data,
    input logic [  5:0] obj_bytes,
    input logic         obj_last,
    input logic [  3:0] obj_job,
    input logic         mobj_valid,
    input logic         mobj_ready,
    input logic [255:0] mobj_data,
    input logic [  5:0] mobj_bytes,
    input logic         mobj_last,
    input logic [  3:0] mobj_job,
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
    input logic [  1:0] block_busy,
    input logic         blk_take,
    input logic         buf_pick,
    input logic         enc_start_valid,
    input logic         enc_start_ready,
    input logic         run_order_buf,
    input logic [  1:0] block_result,
    input logic         drain_free_block,
    input logic         drain_free_coded,
    input logic         drain_buf,
    input logic [  1:0] coded_busy,
    input logic [  1:0] coded_full
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // handshakes
  a_pout_hold :
  assert property (pout_valid && !pout_ready |=> pout_valid && $stable(
      {pout_job, pout_mig, pout_fmt}
  ));
  a_sobj_hold :
  assert property (sobj_valid && !sobj_ready |=> sobj_valid && $stable(
      {sobj_data, sobj_bytes, sobj_last, sobj_job, sobj_clen}
  ));
  a_smobj_hold :
  assert property (smobj_valid && !smobj_ready |=> smobj_valid && $stable(
      {smobj_data, smobj_bytes, smobj_last, smobj_job, smobj_clen}
  ));
  a_obj_hold :
  assume property (obj_valid && !obj_ready |=> obj_valid && $stable(
      {obj_data, obj_bytes, obj_last, obj_job}
  ));
  a_mobj_hold :
  assume property (mobj_valid && !mobj_ready |=> mobj_valid && $stable(
      {mobj_data, mobj_bytes, mobj_last, mobj_job}
  ));

  // one object at a time, words of 1 to 32 bytes
  a_one_output :
  assert property (!(sobj_valid && smobj_valid));
  a_sobj_bytes :
  assert property (sobj_valid |-> sobj_bytes >= 6'd1 && sobj_bytes <= 6'd32);
  a_smobj_bytes :
  assert property (smobj_valid |-> smobj_bytes >= 6'd1 && smobj_bytes <= 6'd32);
  a_one_input :
  assert property (!(obj_ready && mobj_ready));

  // block and output buffers
  a_blk_free :
  assert property (blk_take |-> !block_busy[buf_pick]);
  a_enc_ready :
  assert property (enc_start_valid && enc_start_ready |-> block_busy[run_order_buf] && block_result[run_order_buf]);
  a_free_bb :
  assert property (drain_free_block |-> block_busy[drain_buf]);
  a_free_ob :
  assert property (drain_free_coded |-> coded_busy[drain_buf] && coded_full[drain_buf]);

  // plan order, jobs and clen
  typedef struct {
    bit       mig;
    bit       fmt;
    bit [3:0] job;
    int       in_bytes;
  } plan_t;

  plan_t plans       [$];
  int    in_plan;
  int    in_count;
  int    out_count;
  int    plans_sent;
  int    plans_taken;
  bit    order_ok;
  bit    clen_ok;
  bit    count_ok;
  string why;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plans.delete();
      in_plan     = 0;
      in_count    = 0;
      out_count   = 0;
      plans_sent  = 0;
      plans_taken = 0;
      order_ok    = 1'b1;
      clen_ok     = 1'b1;
      count_ok    = 1'b1;
    end else begin
      order_ok = 1'b1;
      clen_ok  = 1'b1;
      why      = "";

      if (pin_valid && pin_ready) begin
        automatic plan_t p;
        p.mig      = pin_mig;
        p.fmt      = pin_fmt;
        p.job      = 4'd0;
        p.in_bytes = -1;
        plans.push_back(p);
        plans_taken++;
      end
      if (pout_valid && pout_ready) plans_sent++;
      count_ok = (plans_sent <= plans_taken);

      // inputs taken only from the source of the oldest plan still open
      if (obj_valid && obj_ready || mobj_valid && mobj_ready) begin
        automatic bit m = mobj_valid && mobj_ready;
        if (plans.size() <= in_plan || plans[in_plan].mig != m) begin
          order_ok = 1'b0;
          why = "object taken from the wrong source";
        end else begin
          if (in_count == 0) plans[in_plan].job = m ? mobj_job : obj_job;
          in_count += m ? mobj_bytes : obj_bytes;
          if (m ? mobj_last : obj_last) begin
            plans[in_plan].in_bytes = in_count;
            in_plan++;
            in_count = 0;
          end
        end
      end

      // outputs in plan order, clen equal to the bytes emitted
      if (sobj_valid && sobj_ready || smobj_valid && smobj_ready) begin
        automatic bit m = smobj_valid && smobj_ready;
        automatic logic [3:0] job = m ? smobj_job : sobj_job;
        out_count += m ? smobj_bytes : sobj_bytes;
        if (plans.size() == 0 || (in_plan == 0 && in_count == 0)) begin
          order_ok = 1'b0;
          why = "object emitted before its first word was taken";
        end else if (plans[0].mig != m || plans[0].job != job) begin
          order_ok = 1'b0;
          $sformat(why, "object out of plan order (port %0d job %0d, expected port %0d job %0d)",
                   m, job, plans[0].mig, plans[0].job);
        end else if (m ? smobj_last : sobj_last) begin
          if ((m ? smobj_clen : sobj_clen) != out_count) begin
            clen_ok = 1'b0;
            $sformat(why, "clen %0d, %0d bytes emitted", m ? smobj_clen : sobj_clen, out_count);
          end else if (!plans[0].fmt && out_count != plans[0].in_bytes) begin
            clen_ok = 1'b0;
            $sformat(why, "pass-through object of %0d bytes left with %0d", plans[0].in_bytes,
                     out_count);
          end
          void'(plans.pop_front());
          if (in_plan > 0) in_plan--;
          out_count = 0;
        end
      end
    end
  end

  a_order :
  assert property (order_ok)
  else $error("en_hfc: %s", why);
  a_clen :
  assert property (clen_ok)
  else $error("en_hfc: %s", why);
  a_plan_count :
  assert property (count_ok);

  // block order: every output byte is an input byte of its object in order, or a byte of the
  // coded form of a whole coded candidate, and every input byte is accounted for at the end
  typedef struct {
    bit  fmt;
    bit  done;
    byte unsigned data[$];
  } stream_t;

  localparam int WALK_HDR = 0;
  localparam int WALK_COPY = 1;
  localparam int WALK_CODED = 2;

  stream_t      streams    [$];
  bit           walk_first;
  int           walk_mode;
  int           walk_left;
  int           walk_at;
  int           walk_coded_at;
  logic  [63:0] walk_in_hdr;
  logic  [63:0] walk_out_hdr;
  int           walk_hdr_count;
  byte unsigned walk_hdr_bytes[8];
  bit           stream_ok;
  bit           stream_end_ok;
  string        stream_why;

  function automatic bit hdr_broken(logic [63:0] hdr);
    return hdr[16:0] == 17'd0 || hdr[16:0] > 17'd65536 || (hdr[30] && hdr[31]);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      streams.delete();
      walk_first    = 1'b1;
      stream_ok     = 1'b1;
      stream_end_ok = 1'b1;
    end else begin
      stream_ok     = 1'b1;
      stream_end_ok = 1'b1;
      if (pin_valid && pin_ready) begin
        automatic stream_t st;
        st.fmt  = pin_fmt;
        st.done = 1'b0;
        streams.push_back(st);
      end
      for (int k = 0; k < streams.size(); k++) begin
        if (!streams[k].done) begin
          automatic bit m = mobj_valid && mobj_ready;
          if (obj_valid && obj_ready || m) begin
            for (int i = 0; i < (m ? mobj_bytes : obj_bytes); i++) begin
              streams[k].data.push_back(m ? mobj_data[8*i+:8] : obj_data[8*i+:8]);
            end
            if (m ? mobj_last : obj_last) streams[k].done = 1'b1;
          end
          break;
        end
      end

      if ((sobj_valid && sobj_ready || smobj_valid && smobj_ready) && streams.size() > 0) begin
        automatic bit m = smobj_valid && smobj_ready;
        automatic int n = m ? smobj_bytes : sobj_bytes;
        if (walk_first) begin
          walk_mode = streams[0].fmt ? WALK_HDR : WALK_COPY;
          walk_left = -1;
          walk_at = 0;
          walk_hdr_count = 0;
        end
        for (int i = 0; i < n; i++) begin
          automatic byte unsigned value = m ? smobj_data[8*i+:8] : sobj_data[8*i+:8];
          if (walk_mode == WALK_HDR) begin
            walk_hdr_bytes[walk_hdr_count] = value;
            walk_out_hdr[8*walk_hdr_count+:8] = value;
            walk_hdr_count++;
            if (walk_hdr_count == 8) begin
              walk_hdr_count = 0;
              if (walk_at + 8 > streams[0].data.size()) begin
                stream_ok = 1'b0;
                stream_why = "output header ahead of its input";
              end else begin
                for (int j = 0; j < 8; j++) walk_in_hdr[8*j+:8] = streams[0].data[walk_at+j];
                if (walk_out_hdr == walk_in_hdr) begin
                  walk_at += 8;
                  walk_mode = WALK_COPY;
                  walk_left = hdr_broken(walk_in_hdr) ? -1 : int'(walk_in_hdr[16:0]);
                  if (walk_left == 0) walk_mode = WALK_HDR;
                end else if (hdr_broken(walk_in_hdr) || walk_in_hdr[30] ||
                             walk_out_hdr[31:17] != 15'b010_0000_0000_0000 ||
                             walk_out_hdr[63:32] != walk_in_hdr[63:32] ||
                             int'(walk_out_hdr[16:0]) + 512 > int'(walk_in_hdr[16:0]) ||
                             walk_at + 8 + int'(walk_in_hdr[16:0]) > streams[0].data.size()) begin
                  stream_ok = 1'b0;
                  $sformat(stream_why, "header %h left as %h", walk_in_hdr, walk_out_hdr);
                end else begin
                  walk_at += 8 + int'(walk_in_hdr[16:0]);
                  walk_mode = WALK_CODED;
                  walk_left = int'(walk_out_hdr[16:0]);
                  walk_coded_at = 0;
                end
              end
            end
          end else if (walk_mode == WALK_COPY) begin
            if (walk_at >= streams[0].data.size() || streams[0].data[walk_at] != value) begin
              stream_ok = 1'b0;
              $sformat(stream_why, "byte %0d of the object differs or was never taken", walk_at);
            end
            walk_at++;
            if (walk_left > 0) begin
              walk_left--;
              if (walk_left == 0) walk_mode = WALK_HDR;
            end
          end else begin
            // the form bit and n of the descriptor follow from the block that was coded
            if (walk_coded_at == 0 && value[0] != walk_in_hdr[31]) stream_ok = 1'b0;
            if (walk_coded_at >= 1 && walk_coded_at <= 3 &&
                value != 8'(({15'd0, walk_in_hdr[16:0]} >> (8 * (walk_coded_at - 1))))) begin
              stream_ok = 1'b0;
            end
            if (!stream_ok) stream_why = "descriptor of a coded block does not match its block";
            walk_coded_at++;
            walk_left--;
            if (walk_left == 0) walk_mode = WALK_HDR;
          end
        end

        // at the object's end every input byte has left, in a block cut short only by the end
        if (m ? smobj_last : sobj_last) begin
          if (!streams[0].done || walk_at + walk_hdr_count != streams[0].data.size() ||
              walk_mode == WALK_CODED) begin
            stream_end_ok = 1'b0;
            $sformat(stream_why, "object ended after %0d of %0d input bytes", walk_at + walk_hdr_count,
                     streams[0].data.size());
          end
          for (int j = 0; j < walk_hdr_count; j++) begin
            if (walk_at + j >= streams[0].data.size() || walk_hdr_bytes[j] != streams[0].data[walk_at+j]) begin
              stream_end_ok = 1'b0;
              stream_why = "cut header left changed";
            end
          end
          void'(streams.pop_front());
        end
        walk_first = m ? smobj_last : sobj_last;
      end
    end
  end

  a_obj_stream :
  assert property (stream_ok)
  else $error("en_hfc: %s", stream_why);
  a_obj_end :
  assert property (stream_end_ok)
  else $error("en_hfc: %s", stream_why);

  // no deadlock: while the output of the oldest object still to leave is ready and that object is
  // taken whole or offered by its source, a word is taken or leaves within STALL_MAX cycles, which
  // holds two 64 KiB blocks coded one after the other
  localparam int STALL_MAX = 32768;

  int stall;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall <= 0;
    end else if (sobj_valid && sobj_ready || smobj_valid && smobj_ready || obj_valid && obj_ready ||
                 mobj_valid && mobj_ready || plans.size() == 0 ||
                 !(plans[0].mig ? smobj_ready : sobj_ready) ||
                 !(streams.size() > 0 && streams[0].done || (plans[0].mig ? mobj_valid : obj_valid))) begin
      stall <= 0;
    end else begin
      stall <= stall + 1;
    end
  end

  a_no_stall :
  assert property (stall < STALL_MAX)
  else $error("en_hfc: nothing taken or emitted for %0d cycles with the outputs ready", stall);

endmodule



bind en_hfc en_hfc_chk u_en_hfc_chk (.*);
