// covers: REQ-GET-111 REQ-GET-112 REQ-GET-113 REQ-GET-114
module tb_en_get_arc;

  `include "en_defs.vh"

  localparam int WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = ~clk;

  // assert reset before the first edge so the asynchronous reset acts at once
  initial #1 rst_n = 1'b0;

  logic mres_valid, mres_ready, mres_fmt;
  logic [3:0] mres_job;
  logic bstr_valid, bstr_ready, bstr_last, bmig_valid, bmig_ready;
  logic [255:0] bstr_data;
  logic [5:0] bstr_bytes;
  logic [3:0] bmig_job;
  logic gstr_valid, gstr_ready, gstr_last, gstr_bad;
  logic [255:0] gstr_data;
  logic [5:0] gstr_bytes;
  logic mobj_valid, mobj_ready, mobj_last;
  logic [255:0] mobj_data;
  logic [5:0] mobj_bytes;
  logic [3:0] mobj_job;
  logic [31:0] mobj_clen;
  logic cgo_valid, cgo_ready, cgo_ok, mgo_valid, mgo_ready, mgo_ok;
  logic [3:0] cgo_job, mgo_job;
  logic [2:0] hfd_busy;

  en_get_arc u_dut (.*);

  int errors = 0;
  int rate_in = 80;
  int rate_out = 70;
  int count = 40;

  function automatic void fail(string text);
    errors++;
    $error("%s", text);
  endfunction

  // objects: stored bytes, kind, and whether en_hfd must mark a block bad
  typedef struct {
    bit mig;
    bit fmt;
    bit bad;
    bit go_ok;
    bit arc;
    int job;
    int first;
    int len;
    int efirst;
    int elen;
  } obj_t;

  obj_t objs[$];
  byte unsigned bytes_q[$];
  byte unsigned exp_q[$];
  string vectors;

  // a raw block passes every decoder unchanged
  task automatic add_raw(int len);
    longint unsigned h = 64'(len) | (64'd1 << EN_BHDR_RAW) | (64'($urandom) << EN_BHDR_CRC);
    for (int i = 0; i < 8; i++) bytes_q.push_back(h[8*i+:8]);
    repeat (len) bytes_q.push_back(8'($urandom));
  endtask

  // an archive block whose form byte has reserved bits set: rejected as RESERVED before decoding,
  // so it leaves unchanged, and bad only in an object that is decoded
  task automatic add_reserved(int len);
    longint unsigned h = 64'(len) | (64'd1 << EN_BHDR_ARC) | (64'($urandom) << EN_BHDR_CRC);
    for (int i = 0; i < 8; i++) bytes_q.push_back(h[8*i+:8]);
    bytes_q.push_back(8'h02);
    repeat (len - 1) bytes_q.push_back(8'($urandom));
  endtask

  task automatic build();
    for (int n = 0; n < count; n++) begin
      obj_t o;
      int blocks = $urandom_range(1, 4);
      int reserved_at = ($urandom_range(0, 2) == 0) ? $urandom_range(0, blocks - 1) : -1;
      o.mig = $urandom_range(0, 1);
      o.fmt = o.mig && $urandom_range(0, 1);
      o.job = n % 16;
      o.go_ok = $urandom_range(0, 3) != 0;
      o.first = bytes_q.size();
      for (int b = 0; b < blocks; b++) begin
        if (b == reserved_at) add_reserved($urandom_range(EN_ARC_DESC_BYTES, 900));
        else add_raw($urandom_range(1, 1500));
      end
      o.len = bytes_q.size() - o.first;
      o.efirst = exp_q.size();
      o.elen = o.len;
      for (int i = 0; i < o.len; i++) exp_q.push_back(bytes_q[o.first+i]);
      o.arc = reserved_at >= 0;
      o.bad = o.arc && !(o.mig && o.fmt);
      objs.push_back(o);
    end
  endtask

  // objects of the model: stored form, and the output of en_hfd for the object's decode
  task automatic load(string path);
    int fd = $fopen(path, "r");
    int n;
    int total;
    if (fd == 0) $fatal(1, "cannot open %s", path);
    n = $fscanf(fd, " %d", total);
    for (int j = 0; j < total; j++) begin
      obj_t o;
      string tag;
      int mig, fmt, bad, go_ok;
      n = $fscanf(fd, " %s %d %d %d %d %d %d", tag, mig, fmt, bad, go_ok, o.len, o.elen);
      if (n != 7 || tag != "O") $fatal(1, "%s: bad object line %0d", path, j);
      o.mig = mig;
      o.fmt = fmt;
      o.bad = bad;
      o.go_ok = go_ok;
      o.arc = mig && fmt;
      o.job = j % 16;
      o.first = bytes_q.size();
      o.efirst = exp_q.size();
      for (int part = 0; part < 2; part++) begin
        int left = part == 0 ? o.len : o.elen;
        while (left > 0) begin
          logic [255:0] word;
          int nb;
          n = $fscanf(fd, " %s %d %h", tag, nb, word);
          if (n != 3 || tag != "W") $fatal(1, "%s: bad word line in object %0d", path, j);
          for (int i = 0; i < nb; i++) begin
            if (part == 0) bytes_q.push_back(word[8*i+:8]);
            else exp_q.push_back(word[8*i+:8]);
          end
          left -= nb;
        end
      end
      objs.push_back(o);
    end
    $fclose(fd);
  endtask

  // the phase b side: mres before the stream of a MIGRATE, words of 32 bytes but the last, and at
  // most two MIGRATEs whose go has not been taken
  int mgo_seen = 0;
  int sent_obj = 0;
  int sent_pos = 0;
  int mig_started = 0;
  bit mres_done = 0;
  int go_queue[$];
  int go_sent = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bstr_valid <= 1'b0;
      bmig_valid <= 1'b0;
      mres_valid <= 1'b0;
      cgo_valid  <= 1'b0;
    end else begin
      mres_ready <= $urandom_range(0, 1);
      if (mres_valid && mres_ready) begin
        mres_valid <= 1'b0;
        mres_done  = 1;
      end
      if ((bstr_valid || bmig_valid) && bstr_ready) begin
        bstr_valid <= 1'b0;
        bmig_valid <= 1'b0;
        sent_pos += int'(bstr_bytes);
        if (bstr_last) begin
          if (objs[sent_obj].mig) go_queue.push_back(sent_obj);
          sent_obj++;
          sent_pos  = 0;
          mres_done = 0;
        end
      end
      if (sent_obj < objs.size() && !bstr_valid && !bmig_valid && !mres_valid) begin
        automatic obj_t o = objs[sent_obj];
        if (o.mig && !mres_done && sent_pos == 0 && mig_started - mgo_seen < 2) begin
          mres_valid <= 1'b1;
          mres_job   <= 4'(o.job);
          mres_fmt   <= o.fmt;
          mig_started++;
        end else if ((!o.mig || mres_done) && $urandom_range(0, 99) < rate_in) begin
          automatic int left = o.len - sent_pos;
          automatic int take = left > 32 ? 32 : left;
          automatic logic [255:0] word = '0;
          for (int i = 0; i < take; i++) word[8*i+:8] = bytes_q[o.first+sent_pos+i];
          bstr_valid <= !o.mig;
          bmig_valid <= o.mig;
          bstr_data  <= word;
          bstr_bytes <= 6'(take);
          bstr_last  <= take == left;
          bmig_job   <= 4'(o.job);
        end
      end

      // go of the control part, some time after the object has been emitted
      if (cgo_valid && cgo_ready) begin
        cgo_valid <= 1'b0;
        go_sent++;
      end
      if (!cgo_valid && go_sent < go_queue.size() && $urandom_range(0, 9) == 0) begin
        cgo_valid <= 1'b1;
        cgo_job   <= 4'(objs[go_queue[go_sent]].job);
        cgo_ok    <= objs[go_queue[go_sent]].go_ok;
      end
    end
  end

  // output side: every object in order on its stream, the same bytes, its flags
  int out_obj = 0;
  int out_pos = 0;
  bit out_bad = 0;
  int mobj_done[$];
  int seen_bad = 0;
  int seen_arc_pass = 0;

  always @(posedge clk) begin
    gstr_ready <= $urandom_range(0, 99) < rate_out;
    mobj_ready <= $urandom_range(0, 99) < rate_out;
    mgo_ready  <= $urandom_range(0, 99) < rate_out;
    if (rst_n) begin
      if (gstr_valid && mobj_valid) fail("gstr and mobj valid together");
      if ((gstr_valid && gstr_ready) || (mobj_valid && mobj_ready)) begin
        automatic bit is_mig = mobj_valid;
        automatic logic [255:0] data = is_mig ? mobj_data : gstr_data;
        automatic int nb = is_mig ? int'(mobj_bytes) : int'(gstr_bytes);
        automatic bit last = is_mig ? mobj_last : gstr_last;
        if (out_obj >= objs.size()) begin
          fail("word after the last object");
        end else begin
          automatic obj_t o = objs[out_obj];
          if (is_mig != o.mig) fail($sformatf("object %0d on the wrong stream", out_obj));
          if (is_mig && mobj_job != 4'(o.job))
            fail($sformatf("object %0d: mobj job %0d", out_obj, mobj_job));
          // the bytes of a rejected block are not defined beyond their count
          for (int i = 0; i < nb && !o.bad; i++)
            if (out_pos + i >= o.elen || data[8*i+:8] != exp_q[o.efirst+out_pos+i])
              fail($sformatf("object %0d: byte %0d differs", out_obj, out_pos + i));
          if (!is_mig && gstr_bad) out_bad = 1;
          out_pos += nb;
          if (last != (out_pos == o.elen))
            fail($sformatf("object %0d: last at %0d of %0d bytes", out_obj, out_pos, o.elen));
          if (is_mig && last && mobj_clen != 32'(o.elen))
            fail($sformatf("object %0d: clen %0d, expected %0d", out_obj, mobj_clen, o.elen));
          if (last) begin
            if (!o.mig && out_bad != o.bad)
              fail($sformatf("object %0d: bad %0d, expected %0d", out_obj, out_bad, o.bad));
            if (o.bad) seen_bad++;
            if (o.mig && o.fmt && o.arc) seen_arc_pass++;
            if (o.mig) mobj_done.push_back(out_obj);
            out_obj++;
            out_pos = 0;
            out_bad = 0;
          end
        end
      end
      if (mgo_valid && mgo_ready) begin
        if (mgo_seen >= mobj_done.size()) begin
          fail("mgo before its object has left en_hfd");
        end else begin
          automatic obj_t o = objs[mobj_done[mgo_seen]];
          if (mgo_job != 4'(o.job) || mgo_ok != (o.go_ok && !o.bad))
            fail($sformatf(
                 "mgo %0d: job %0d ok %0d, expected job %0d ok %0d",
                 mgo_seen,
                 mgo_job,
                 mgo_ok,
                 o.job,
                 o.go_ok && !o.bad
                 ));
        end
        mgo_seen++;
      end
    end
  end

  initial begin
    int cycles = 0;
    cgo_job = 0;
    cgo_ok = 0;
    mres_job = 0;
    mres_fmt = 0;
    bstr_data = '0;
    bstr_bytes = 0;
    bstr_last = 0;
    bmig_job = 0;
    mres_ready = 0;
    gstr_ready = 0;
    mobj_ready = 0;
    mgo_ready = 0;
    void'($value$plusargs("rate_in=%d", rate_in));
    void'($value$plusargs("rate_out=%d", rate_out));
    void'($value$plusargs("count=%d", count));
    if ($value$plusargs("vectors=%s", vectors)) load(vectors);
    else build();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    while ((out_obj < objs.size() || mgo_seen < go_queue.size()) && cycles < WATCHDOG) begin
      @(posedge clk);
      cycles++;
    end
    if (cycles >= WATCHDOG) fail($sformatf("timeout with %0d of %0d objects out", out_obj, objs.size()));
    repeat (20) @(posedge clk);
    if (mgo_valid) fail("mgo left over");
    if (seen_bad == 0) fail("no object with a bad block");
    if (seen_arc_pass == 0) fail("no MIGRATE into an archive tier with an archive block");
    $display("%0d objects, %0d with a bad block, %0d archive objects passed, %0d goes, %0d cycles",
             objs.size(), seen_bad, seen_arc_pass, mgo_seen, cycles);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
