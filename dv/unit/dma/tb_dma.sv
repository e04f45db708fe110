// DMA unit testbench

module tb_dma;
  import vol_pkg::*;

  localparam int NumStreams = 4;
  localparam int MaxOutstanding = 16;
  localparam longint unsigned PageBytes = 4096;
  localparam int unsigned IdleTimeout = 200000;
  localparam int PairRounds = 40;

  // ---------------------------------------------------------------------------
  // Clock, reset and knobs
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  int unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Percent chance per cycle that each side is willing
  int ar_ready_pct = 100;
  int r_valid_pct = 100;
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  int b_valid_pct = 100;
  int rec_ready_pct = 100;
  int cmd_valid_pct = 100;
  int beat_valid_pct = 100;
  int lat_min = 10;
  int lat_max = 10;
  bit pace_mode = 1'b0;

  // Stop W after the next WLAST until released
  bit w_stall_armed = 1'b0;
  bit w_stall = 1'b0;

  // Hold error beats and write responses
  bit pair_mode = 1'b0;
  int unsigned r_free_at = '1;
  int unsigned b_free_at = '1;
  bit r_held;
  bit b_held;

  int fails;
  int test_fails;
  int passed;
  int failed;

  function automatic bit chance(int pct);
    return $urandom_range(99, 0) < pct;
  endfunction

  function automatic void fail(string msg);
    $display("[%0d] FAIL: %s", cycle, msg);
    fails++;
  endfunction

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  vol_axi_req_t axi_req;
  vol_axi_rsp_t axi_rsp;
  logic [NumStreams-1:0] rd_valid;
  logic [NumStreams-1:0] rd_ready;
  vol_rd_cmd_t [NumStreams-1:0] rd_cmd;
  logic wr_valid;
  logic wr_ready;
  vol_llr_cmd_t wr_cmd;
  logic stat_valid;
  logic stat_ready;
  vol_stat_cmd_t stat_cmd;
  logic beat_valid;
  logic beat_ready;
  vol_wr_beat_t beat;
  logic [NumStreams-1:0] rec_valid;
  logic [NumStreams-1:0] rec_ready;
  vol_rd_rec_t [NumStreams-1:0] rec;
  logic evt_valid;
  vol_dma_evt_t evt;

  vol_dma #(
      .Cfg(VolCfgDefault)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .axi_req_o   (axi_req),
      .axi_rsp_i   (axi_rsp),
      .rd_valid_i  (rd_valid),
      .rd_ready_o  (rd_ready),
      .rd_i        (rd_cmd),
      .wr_valid_i  (wr_valid),
      .wr_ready_o  (wr_ready),
      .wr_i        (wr_cmd),
      .stat_valid_i(stat_valid),
      .stat_ready_o(stat_ready),
      .stat_i      (stat_cmd),
      .beat_valid_i(beat_valid),
      .beat_ready_o(beat_ready),
      .beat_i      (beat),
      .rec_valid_o (rec_valid),
      .rec_ready_i (rec_ready),
      .rec_o       (rec),
      .evt_valid_o (evt_valid),
      .evt_o       (evt)
  );

  // ---------------------------------------------------------------------------
  // Memory image
  // ---------------------------------------------------------------------------

  logic [255:0] mem[longint unsigned];

  // Fill unwritten memory with a fixed function of the byte address
  function automatic logic [7:0] pattern_byte(longint unsigned addr);
    longint unsigned mixed;
    mixed = addr * 64'h9E37_79B9_7F4A_7C15;
    return mixed[63:56] ^ addr[7:0];
  endfunction

  function automatic logic [255:0] mem_beat(longint unsigned beat_index);
    logic [255:0] value;
    if (mem.exists(beat_index)) begin
      return mem[beat_index];
    end
    for (int i = 0; i < 32; i++) begin
      value[8*i+:8] = pattern_byte(beat_index * 32 + longint'(i));
    end
    return value;
  endfunction

  function automatic logic [7:0] mem_byte(longint unsigned addr);
    logic [255:0] value;
    value = mem_beat(addr >> 5);
    return value[8*addr[4:0]+:8];
  endfunction

  // ---------------------------------------------------------------------------
  // AXI read slave
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned addr;
    int len;
    int unsigned ready;
  } burst_t;

  typedef struct {
    longint unsigned addr;
    int len;
    int unsigned cycle;
  } bus_log_t;

  burst_t ar_q[$];
  bus_log_t ar_log[$];
  logic [1:0] rd_err_inject[longint unsigned];
  longint unsigned rd_err_hits[$];
  int unsigned last_r_ready;
  int r_beat;
  int rd_outstanding;
  int rd_outstanding_max;

  function automatic void check_burst(string channel, longint unsigned addr, logic [7:0] len,
                                      logic [2:0] size, logic [1:0] burst, logic [3:0] id,
                                      logic [3:0] cache, logic [2:0] prot);
    if (len > 8'd15) fail($sformatf("%s length %0d over 16 beats", channel, len + 1));
    if (size != 3'd5 || burst != AxiBurstIncr || id != '0 || cache != '0 || prot != '0) begin
      fail($sformatf("%s attributes size %0d burst %0d id %0d", channel, size, burst, id));
    end
    if (addr[4:0] != '0) fail($sformatf("%s address %h not beat aligned", channel, addr));
    if ((addr % PageBytes) + (longint'(len) + 1) * 32 > PageBytes) begin
      fail($sformatf("%s burst at %h len %0d crosses 4 KB", channel, addr, len + 1));
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_q.delete();
      axi_rsp.ar_ready <= 1'b0;
      axi_rsp.r_valid <= 1'b0;
      axi_rsp.r_id <= '0;
      axi_rsp.r_data <= '0;
      axi_rsp.r_resp <= '0;
      axi_rsp.r_last <= 1'b0;
      r_beat = 0;
      last_r_ready = 0;
      rd_outstanding = 0;
    end else begin
      // Accept addresses with a latency that keeps bursts in order
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        burst_t item;
        check_burst("AR", axi_req.ar_addr, axi_req.ar_len, axi_req.ar_size, axi_req.ar_burst,
                    axi_req.ar_id, axi_req.ar_cache, axi_req.ar_prot);
        item.addr  = axi_req.ar_addr;
        item.len   = int'(axi_req.ar_len);
        item.ready = cycle + $urandom_range(lat_max, lat_min);
        if (item.ready < last_r_ready) item.ready = last_r_ready;
        last_r_ready = item.ready;
        ar_q.push_back(item);
        ar_log.push_back('{addr: item.addr, len: item.len, cycle: cycle});
        rd_outstanding++;
        if (rd_outstanding > rd_outstanding_max) rd_outstanding_max = rd_outstanding;
        if (rd_outstanding > MaxOutstanding) fail("more than 16 reads outstanding");
      end
      axi_rsp.ar_ready <= chance(ar_ready_pct);

      // Retire the beat taken this cycle
      if (axi_rsp.r_valid && axi_req.r_ready) begin
        if (axi_rsp.r_resp[1]) begin
          note_rd_error((ar_q[0].addr >> 5) + longint'(r_beat), ar_q[0].addr);
        end
        if (axi_rsp.r_last) begin
          void'(ar_q.pop_front());
          r_beat = 0;
          rd_outstanding--;
        end else begin
          r_beat++;
        end
      end

      // Present the next beat, erroring where a test asked for it
      if (!(axi_rsp.r_valid && !axi_req.r_ready)) begin
        r_held = 1'b0;
        if (ar_q.size() > 0 && cycle >= ar_q[0].ready && chance(r_valid_pct)) begin
          longint unsigned beat_index;
          beat_index = (ar_q[0].addr >> 5) + longint'(r_beat);
          r_held = pair_mode && rd_err_inject.exists(beat_index) && cycle < r_free_at;
          axi_rsp.r_valid <= !r_held;
          axi_rsp.r_last  <= r_beat == ar_q[0].len;
          if (r_held) begin
            axi_rsp.r_resp <= AxiRespOkay;
          end else if (rd_err_inject.exists(beat_index)) begin
            axi_rsp.r_resp <= rd_err_inject[beat_index];
            axi_rsp.r_data <= {8{32'hDEAD_BEEF}};
            rd_err_inject.delete(beat_index);
            rd_err_hits.push_back(ar_q[0].addr);
          end else begin
            axi_rsp.r_resp <= AxiRespOkay;
            axi_rsp.r_data <= mem_beat(beat_index);
          end
        end else begin
          axi_rsp.r_valid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AXI write slave
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned addr;
    int len;
    logic [1:0] resp;
    int unsigned ready;
  } bresp_t;

  typedef struct {
    longint unsigned beat_index;
    logic [31:0] strb;
    int unsigned shown;
    int unsigned cycle;
  } wlog_t;

  burst_t aw_q[$];
  bus_log_t aw_log[$];
  wlog_t w_log[$];
  bresp_t b_q[$];
  logic [1:0] wr_err_inject[longint unsigned];
  longint unsigned wr_err_hits[$];
  int unsigned last_b_ready;
  int w_beat;
  bit w_shown;
  int unsigned w_shown_at;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_q.delete();
      b_q.delete();
      axi_rsp.aw_ready <= 1'b0;
      axi_rsp.w_ready <= 1'b0;
      axi_rsp.b_valid <= 1'b0;
      axi_rsp.b_id <= '0;
      axi_rsp.b_resp <= '0;
      w_beat = 0;
      w_shown = 1'b0;
      last_b_ready = 0;
    end else begin
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        burst_t item;
        check_burst("AW", axi_req.aw_addr, axi_req.aw_len, axi_req.aw_size, axi_req.aw_burst,
                    axi_req.aw_id, axi_req.aw_cache, axi_req.aw_prot);
        item.addr  = axi_req.aw_addr;
        item.len   = int'(axi_req.aw_len);
        item.ready = 0;
        aw_q.push_back(item);
        aw_log.push_back('{addr: item.addr, len: item.len, cycle: cycle});
      end
      axi_rsp.aw_ready <= chance(aw_ready_pct);

      // Note the cycle in which each beat is first presented
      if (axi_req.w_valid && !w_shown) begin
        w_shown = 1'b1;
        w_shown_at = cycle;
      end

      // Apply each beat under its strobes
      if (axi_req.w_valid && axi_rsp.w_ready) begin
        w_shown = 1'b0;
        if (aw_q.size() == 0) begin
          fail("W beat before its AW was accepted");
        end else begin
          longint unsigned beat_index;
          logic [255:0] value;
          beat_index = (aw_q[0].addr >> 5) + longint'(w_beat);
          value = mem_beat(beat_index);
          for (int i = 0; i < 32; i++) begin
            if (axi_req.w_strb[i]) value[8*i+:8] = axi_req.w_data[8*i+:8];
          end
          mem[beat_index] = value;
          w_log.push_back('{beat_index: beat_index, strb: axi_req.w_strb, shown: w_shown_at,
                          cycle: cycle});
          if (axi_req.w_last != (w_beat == aw_q[0].len)) fail("WLAST does not match AWLEN");
          if (axi_req.w_last) begin
            bresp_t response;
            if (w_stall_armed) begin
              w_stall_armed = 1'b0;
              w_stall = 1'b1;
            end
            response.addr = aw_q[0].addr;
            response.len  = aw_q[0].len;
            response.resp = AxiRespOkay;
            if (wr_err_inject.exists(aw_q[0].addr >> 5)) begin
              response.resp = wr_err_inject[aw_q[0].addr>>5];
              wr_err_inject.delete(aw_q[0].addr >> 5);
              wr_err_hits.push_back(aw_q[0].addr);
            end
            response.ready = cycle + $urandom_range(lat_max, lat_min);
            if (response.ready < last_b_ready) response.ready = last_b_ready;
            last_b_ready = response.ready;
            b_q.push_back(response);
            void'(aw_q.pop_front());
            w_beat = 0;
          end else begin
            w_beat++;
          end
        end
      end
      // Take W only for a burst whose address was accepted, as a slave may do
      axi_rsp.w_ready <= chance(w_ready_pct) && !w_stall && aw_q.size() != 0;

      // Return responses in order
      if (axi_rsp.b_valid && axi_req.b_ready) begin
        note_wr_response(b_q[0].addr, b_q[0].len, axi_rsp.b_resp);
        void'(b_q.pop_front());
      end
      if (!(axi_rsp.b_valid && !axi_req.b_ready)) begin
        b_held = 1'b0;
        if (b_q.size() > 0 && cycle >= b_q[0].ready && chance(b_valid_pct)) begin
          b_held = pair_mode && cycle < b_free_at;
          axi_rsp.b_valid <= !b_held;
          axi_rsp.b_resp  <= b_q[0].resp;
        end else begin
          axi_rsp.b_valid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Command and beat drivers
  // ---------------------------------------------------------------------------

  vol_rd_cmd_t rd_drv_q[NumStreams][$];
  vol_llr_cmd_t wr_drv_q[$];
  vol_stat_cmd_t stat_drv_q[$];
  vol_wr_beat_t beat_drv_q[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid <= '0;
      rd_cmd <= '0;
      wr_valid <= 1'b0;
      wr_cmd <= '0;
      stat_valid <= 1'b0;
      stat_cmd <= '0;
      beat_valid <= 1'b0;
      beat <= '0;
    end else begin
      for (int k = 0; k < NumStreams; k++) begin
        if (rd_valid[k] && rd_ready[k]) void'(rd_drv_q[k].pop_front());
        if (!(rd_valid[k] && !rd_ready[k])) begin
          if (rd_drv_q[k].size() > 0 && chance(cmd_valid_pct)) begin
            rd_valid[k] <= 1'b1;
            rd_cmd[k]   <= rd_drv_q[k][0];
          end else begin
            rd_valid[k] <= 1'b0;
          end
        end
      end

      if (wr_valid && wr_ready) void'(wr_drv_q.pop_front());
      if (!(wr_valid && !wr_ready)) begin
        if (wr_drv_q.size() > 0 && chance(cmd_valid_pct)) begin
          wr_valid <= 1'b1;
          wr_cmd   <= wr_drv_q[0];
        end else begin
          wr_valid <= 1'b0;
        end
      end

      // Present a status write only once every LLR command of its job has completed
      if (stat_valid && stat_ready) void'(stat_drv_q.pop_front());
      if (!(stat_valid && !stat_ready)) begin
        if (stat_drv_q.size() > 0 && !llr_open(stat_drv_q[0].jseq) && chance(cmd_valid_pct)) begin
          stat_valid <= 1'b1;
          stat_cmd   <= stat_drv_q[0];
        end else begin
          stat_valid <= 1'b0;
        end
      end

      if (beat_valid && beat_ready) void'(beat_drv_q.pop_front());
      if (!(beat_valid && !beat_ready)) begin
        if (beat_drv_q.size() > 0 && chance(beat_valid_pct)) begin
          beat_valid <= 1'b1;
          beat       <= beat_drv_q[0];
        end else begin
          beat_valid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Record checker
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [255:0] data;
    logic last;
    logic [3:0] jseq;
    vol_rd_kind_e kind;
    bit must_poison;
  } exp_rec_t;

  exp_rec_t exp_q[NumStreams][$];
  bit job_may_fail[16];
  bit seen_poison[NumStreams][16];
  int records_checked;
  int records_poisoned;
  int pace_count[NumStreams];
  int unsigned pace_stalls;
  int unsigned pace_first[NumStreams];
  int unsigned pace_last[NumStreams];
  int pace_records[NumStreams];
  int unsigned rate_first[NumStreams];
  int unsigned rate_last[NumStreams];
  int rate_records[NumStreams];

  // Take a record every fourth cycle in pace mode, like the detector at 4 cycles per RE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_ready <= '0;
    end else begin
      for (int k = 0; k < NumStreams; k++) begin
        if (rec_valid[k] && rec_ready[k]) begin
          check_record(k, rec[k]);
          if (rate_records[k] == 0) rate_first[k] = cycle;
          rate_last[k] = cycle;
          rate_records[k]++;
          if (pace_mode) begin
            if (pace_records[k] == 0) pace_first[k] = cycle;
            pace_last[k] = cycle;
            pace_records[k]++;
          end
        end
        if (pace_mode) begin
          pace_count[k] = (rec_valid[k] && rec_ready[k]) ? 3 : (pace_count[k] > 0 ? pace_count[k] - 1 : 0);
          rec_ready[k] <= pace_count[k] == 0;
          if (rec_ready[k] && !rec_valid[k] && pace_records[k] > 0 && exp_q[k].size() > 0) begin
            pace_stalls++;
          end
        end else begin
          rec_ready[k] <= chance(rec_ready_pct);
        end
      end
    end
  end

  function automatic void check_record(int k, vol_rd_rec_t got);
    exp_rec_t want;
    if (exp_q[k].size() == 0) begin
      fail($sformatf("stream %0d: record with none expected", k));
      return;
    end
    want = exp_q[k].pop_front();
    records_checked++;
    if (got.last != want.last || got.jseq != want.jseq || got.kind != want.kind) begin
      fail($sformatf(
           "stream %0d: last/jseq/kind %0d/%0d/%0d, expected %0d/%0d/%0d",
           k,
           got.last,
           got.jseq,
           got.kind,
           want.last,
           want.jseq,
           want.kind
           ));
    end
    if (got.poisoned) begin
      records_poisoned++;
      seen_poison[k][got.jseq] = 1'b1;
      if (!job_may_fail[got.jseq]) fail($sformatf("stream %0d: job %0d poisoned", k, got.jseq));
      if (got.data != '0) fail($sformatf("stream %0d: poisoned record not zero", k));
    end else begin
      if (want.must_poison) fail($sformatf("stream %0d: record after the error not poisoned", k));
      if (seen_poison[k][got.jseq]) begin
        fail($sformatf("stream %0d: clean record of job %0d after a poisoned one", k, got.jseq));
      end
      if (got.data != want.data) begin
        fail($sformatf("stream %0d: data %h, expected %h", k, got.data, want.data));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Event monitor
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [3:0]   jseq;
    vol_wr_kind_e kind;
  } wr_open_t;

  typedef struct {
    logic [3:0] jseq;
    logic rd_err;
    longint unsigned addr;
    int unsigned cycle;
  } err_log_t;

  wr_open_t wr_open[$];
  err_log_t err_log[$];
  bit err_seen[16];
  int unsigned status_err_count;

  // Find an LLR command of a job that has not completed
  function automatic bit llr_open(logic [3:0] jseq);
    foreach (wr_open[i]) begin
      if (wr_open[i].jseq == jseq && wr_open[i].kind == WrLlr) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && evt_valid) begin
      if (evt.rd_err && evt.wr_err) fail("event with both error flags");
      if (evt.rd_err || (evt.wr_err && evt.wr_kind == WrLlr)) begin
        if (err_seen[evt.jseq]) fail($sformatf("second error report for job %0d", evt.jseq));
        if (!job_may_fail[evt.jseq])
          fail($sformatf("unexpected error report for job %0d", evt.jseq));
        err_seen[evt.jseq] = 1'b1;
        err_log.push_back('{jseq: evt.jseq, rd_err: evt.rd_err, addr: evt.addr, cycle: cycle});
        if (evt.rd_err) begin
          $display("[%0d] job %0d reported a read error at %h", cycle, evt.jseq, evt.addr);
        end else begin
          $display("[%0d] job %0d reported a write error at %h", cycle, evt.jseq, evt.addr);
        end
      end
      if (evt.wr_err && evt.wr_kind == WrStatus) status_err_count++;
      if (evt.wr_done) begin
        int found;
        found = -1;
        foreach (wr_open[i]) begin
          if (found < 0 && wr_open[i].jseq == evt.jseq && wr_open[i].kind == evt.wr_kind) begin
            found = i;
          end
        end
        if (found < 0) begin
          fail($sformatf("write completion of job %0d with no open command", evt.jseq));
        end else begin
          wr_open.delete(found);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Event scoreboard
  // ---------------------------------------------------------------------------

  typedef struct {
    vol_dma_evt_t evt;
    int unsigned  cycle;
  } exp_evt_t;

  typedef struct {
    logic [3:0] jseq;
    vol_wr_kind_e kind;
    longint unsigned first_beat;
    longint unsigned last_beat;
  } cmd_span_t;

  bit evt_strict;
  exp_evt_t exp_evt[$];
  cmd_span_t cmd_spans[$];
  logic [3:0] rd_err_job[longint unsigned];
  bit job_poisoned[16];
  int unsigned events_checked;
  int unsigned same_cycle_pairs;

  // Put read events first
  function automatic void expect_event(vol_dma_evt_t want);
    int pos;
    pos = exp_evt.size();
    foreach (exp_evt[i]) begin
      if (exp_evt[i].cycle == cycle && exp_evt[i].evt.rd_err != want.rd_err) same_cycle_pairs++;
    end
    while (want.rd_err && pos > 0) begin
      if (exp_evt[pos-1].cycle != cycle || exp_evt[pos-1].evt.rd_err) break;
      pos--;
    end
    exp_evt.insert(pos, '{evt: want, cycle: cycle});
  endfunction

  // Expect first read error report
  function automatic void note_rd_error(longint unsigned beat_index, longint unsigned burst_addr);
    vol_dma_evt_t want;
    logic [3:0] jseq;
    if (!evt_strict) return;
    if (!rd_err_job.exists(beat_index)) begin
      fail($sformatf("read error on beat %h that no job owns", beat_index * 32));
      return;
    end
    jseq = rd_err_job[beat_index];
    rd_err_job.delete(beat_index);
    if (job_poisoned[jseq]) return;
    job_poisoned[jseq] = 1'b1;
    want = '0;
    want.jseq = jseq;
    want.rd_err = 1'b1;
    want.addr = burst_addr;
    expect_event(want);
  endfunction

  // Expect completions and first errors
  function automatic void note_wr_response(longint unsigned burst_addr, int len, logic [1:0] resp);
    vol_dma_evt_t want;
    longint unsigned beat_index;
    int found;
    bit cmd_last;
    bit report;
    if (!evt_strict) return;
    beat_index = burst_addr >> 5;
    found = -1;
    foreach (cmd_spans[i]) begin
      if (beat_index >= cmd_spans[i].first_beat && beat_index <= cmd_spans[i].last_beat) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      fail($sformatf("write response for %h that no command owns", burst_addr));
      return;
    end
    cmd_last = beat_index + longint'(len) == cmd_spans[found].last_beat;
    report = resp[1] && (cmd_spans[found].kind == WrStatus || !job_poisoned[cmd_spans[found].jseq]);
    want = '0;
    want.jseq = cmd_spans[found].jseq;
    want.wr_err = report;
    want.wr_done = cmd_last;
    want.wr_kind = cmd_spans[found].kind;
    want.addr = burst_addr;
    if (resp[1] && cmd_spans[found].kind == WrLlr) job_poisoned[want.jseq] = 1'b1;
    if (cmd_last && cmd_spans[found].kind == WrStatus) job_poisoned[want.jseq] = 1'b0;
    if (cmd_last) cmd_spans.delete(found);
    if (cmd_last || report) expect_event(want);
  endfunction

  function automatic string evt_text(vol_dma_evt_t item);
    return $sformatf(
        "job %0d rd_err %0b wr_err %0b wr_done %0b kind %0d addr %h",
        item.jseq,
        item.rd_err,
        item.wr_err,
        item.wr_done,
        item.wr_kind,
        item.addr
    );
  endfunction

  // Match events in expected order
  always @(posedge clk) begin
    if (rst_n && evt_valid && evt_strict) begin
      if (exp_evt.size() == 0) begin
        fail($sformatf("event with none expected: %s", evt_text(evt)));
      end else begin
        exp_evt_t head;
        vol_dma_evt_t want;
        bit differs;
        head = exp_evt.pop_front();
        want = head.evt;
        differs = evt.jseq !== want.jseq || evt.rd_err !== want.rd_err
            || evt.wr_err !== want.wr_err || evt.wr_done !== want.wr_done;
        if (!want.rd_err && evt.wr_kind !== want.wr_kind) differs = 1'b1;
        if ((want.rd_err || want.wr_err) && evt.addr !== want.addr) differs = 1'b1;
        if (differs) fail($sformatf("event %s, expected %s", evt_text(evt), evt_text(want)));
        events_checked++;
      end
    end
  end

  // Check that nothing leaves the block in reset, from the second clock edge of the run on. At
  // time zero a reset that starts low has no falling edge, so the flops keep their random
  // initial values until the first clock edge, and this check would race with that edge.
  bit clock_seen = 1'b0;
  always @(posedge clk) begin
    clock_seen <= 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n && clock_seen) begin
      if (axi_req.ar_valid || axi_req.aw_valid || axi_req.w_valid || rec_valid != '0 || evt_valid)
      begin
        fail("valid asserted during reset");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned beat_index;
    logic [255:0] old_beat;
    logic [255:0] data;
    logic [31:0] strb;
    logic [3:0] jseq;
    bit must_drop;
  } wr_check_t;

  wr_check_t wr_checks[$];

  task automatic push_read(int unsigned k, logic [3:0] jseq, longint unsigned addr, int bytes,
                           int rec_bytes, bit must_poison = 1'b0);
    vol_rd_cmd_t cmd;
    int pos;
    cmd.kind = vol_rd_kind_e'(k);
    cmd.jseq = jseq;
    cmd.addr = addr;
    cmd.bytes = LenW'(bytes);
    cmd.rec_bytes = 6'(rec_bytes);
    rd_drv_q[k].push_back(cmd);
    pos = 0;
    while (pos < bytes) begin
      exp_rec_t want;
      int n;
      n = (bytes - pos < rec_bytes) ? bytes - pos : rec_bytes;
      want.data = '0;
      for (int i = 0; i < n; i++) want.data[8*i+:8] = mem_byte(addr + 64'(pos + i));
      want.last = pos + n >= bytes;
      want.jseq = jseq;
      want.kind = vol_rd_kind_e'(k);
      want.must_poison = must_poison;
      exp_q[k].push_back(want);
      pos += n;
    end
  endtask

  task automatic push_write(logic [3:0] jseq, longint unsigned addr, int beats,
                            bit must_drop = 1'b0);
    vol_llr_cmd_t cmd;
    cmd = '0;
    cmd.jseq = jseq;
    cmd.addr = addr;
    cmd.beats = LenW'(beats);
    wr_drv_q.push_back(cmd);
    wr_open.push_back('{jseq: jseq, kind: WrLlr});
    for (int b = 0; b < beats; b++) begin
      vol_wr_beat_t item;
      wr_check_t check;
      for (int w = 0; w < 8; w++) item.data[32*w+:32] = $urandom();
      item.strb = $urandom();
      item.last = b == beats - 1;
      beat_drv_q.push_back(item);
      check.beat_index = (addr >> 5) + longint'(b);
      check.old_beat = mem_beat(check.beat_index);
      check.data = item.data;
      check.strb = item.strb;
      check.jseq = jseq;
      check.must_drop = must_drop;
      wr_checks.push_back(check);
    end
  endtask

  task automatic push_status(logic [3:0] jseq, longint unsigned addr);
    vol_stat_cmd_t cmd;
    wr_check_t     check;
    cmd = '0;
    cmd.jseq = jseq;
    cmd.addr = addr;
    for (int w = 0; w < 8; w++) cmd.data[32*w+:32] = $urandom();
    stat_drv_q.push_back(cmd);
    wr_open.push_back('{jseq: jseq, kind: WrStatus});
    check.beat_index = addr >> 5;
    check.old_beat = mem_beat(check.beat_index);
    check.data = cmd.data;
    check.strb = '1;
    check.jseq = jseq;
    check.must_drop = 1'b0;
    wr_checks.push_back(check);
  endtask

  // Check memory against every write pushed since the last check
  task automatic check_writes();
    foreach (wr_checks[i]) begin
      logic [255:0] got;
      logic [255:0] want;
      got  = mem_beat(wr_checks[i].beat_index);
      want = wr_checks[i].old_beat;
      for (int b = 0; b < 32; b++) begin
        if (wr_checks[i].strb[b]) want[8*b+:8] = wr_checks[i].data[8*b+:8];
      end
      if (wr_checks[i].must_drop) begin
        if (got != wr_checks[i].old_beat) begin
          fail($sformatf("dropped beat at %h reached memory", wr_checks[i].beat_index * 32));
        end
      end else if (job_may_fail[wr_checks[i].jseq]) begin
        for (int b = 0; b < 32; b++) begin
          if (got[8*b+:8] != want[8*b+:8] && got[8*b+:8] != wr_checks[i].old_beat[8*b+:8]) begin
            fail($sformatf(
                 "byte %0d of beat %h neither old nor new", b, wr_checks[i].beat_index * 32));
          end
        end
      end else if (got != want) begin
        fail($sformatf("beat %h is %h, expected %h", wr_checks[i].beat_index * 32, got, want));
      end
    end
    wr_checks.delete();
  endtask

  function automatic bit streams_idle();
    for (int k = 0; k < NumStreams; k++) begin
      if (rd_drv_q[k].size() != 0 || exp_q[k].size() != 0 || rd_valid[k]) return 1'b0;
    end
    return wr_drv_q.size() == 0 && stat_drv_q.size() == 0 && beat_drv_q.size() == 0
        && wr_open.size() == 0 && ar_q.size() == 0 && aw_q.size() == 0 && b_q.size() == 0
        && !wr_valid && !stat_valid && !beat_valid && !axi_rsp.b_valid
        && !axi_rsp.r_valid;
  endfunction

  task automatic wait_idle(string what);
    int unsigned start;
    start = cycle;
    while (!streams_idle()) begin
      @(posedge clk);
      if (cycle - start > IdleTimeout) begin
        fail($sformatf(
             "%s: timeout, %0d %0d %0d %0d records and %0d writes open",
             what,
             exp_q[0].size(),
             exp_q[1].size(),
             exp_q[2].size(),
             exp_q[3].size(),
             wr_open.size()
             ));
        return;
      end
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic wait_error(logic [3:0] jseq);
    int unsigned start;
    start = cycle;
    while (!err_seen[jseq]) begin
      @(posedge clk);
      if (cycle - start > IdleTimeout) begin
        fail($sformatf("no error report for job %0d", jseq));
        return;
      end
    end
  endtask

  function automatic bit overlaps(bus_log_t item, longint unsigned base, longint unsigned bytes);
    longint unsigned last;
    last = item.addr + (longint'(item.len) + 1) * 32;
    return item.addr < base + bytes && last > base;
  endfunction

  function automatic int count_bursts(bus_log_t log_q[$], longint unsigned base,
                                      longint unsigned bytes);
    int hits;
    hits = 0;
    foreach (log_q[i]) if (overlaps(log_q[i], base, bytes)) hits++;
    return hits;
  endfunction

  function automatic void set_knobs(int ready_pct, int latency_min, int latency_max);
    ar_ready_pct = ready_pct;
    r_valid_pct = ready_pct;
    aw_ready_pct = ready_pct;
    w_ready_pct = ready_pct;
    b_valid_pct = ready_pct;
    rec_ready_pct = ready_pct;
    cmd_valid_pct = ready_pct;
    beat_valid_pct = ready_pct;
    lat_min = latency_min;
    lat_max = latency_max;
  endfunction

  task automatic begin_test(string name);
    $display("[%0d] tb_dma: %s", cycle, name);
    test_fails = fails;
    for (int j = 0; j < 16; j++) begin
      job_may_fail[j] = 1'b0;
      err_seen[j] = 1'b0;
      for (int k = 0; k < NumStreams; k++) seen_poison[k][j] = 1'b0;
    end
    ar_log.delete();
    aw_log.delete();
    w_log.delete();
    err_log.delete();
    rd_err_hits.delete();
    wr_err_hits.delete();
    status_err_count = 0;
  endtask

  task automatic end_test(string name);
    if (fails == test_fails) begin
      passed++;
      $display("[%0d] tb_dma: %s passed", cycle, name);
    end else begin
      failed++;
      $display("[%0d] tb_dma: %s FAILED with %0d errors", cycle, name, fails - test_fails);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_record_sizes();
    begin_test("records of 1 to 32 bytes from every start offset");
    set_knobs(100, 4, 12);
    for (int rec_bytes = 1; rec_bytes <= 32; rec_bytes++) begin
      int k;
      int offset;
      int bytes;
      k = rec_bytes % NumStreams;
      offset = $urandom_range(31, 0);
      bytes = rec_bytes * $urandom_range(6, 1) + $urandom_range(rec_bytes - 1, 0);
      push_read(k, 4'(rec_bytes % 16),
                64'h0001_0000 + longint'(rec_bytes) * 1024 + longint'(offset), bytes, rec_bytes);
    end
    for (int offset = 0; offset < 32; offset++) begin
      push_read(offset % NumStreams, 4'd1,
                64'h0002_0000 + longint'(offset) * 256 + longint'(offset), 32 + offset, 32);
      push_read((offset + 1) % NumStreams, 4'd2,
                64'h0003_0000 + longint'(offset) * 256 + longint'(offset), 1, 1);
    end
    wait_idle("record sizes");
    $display("[%0d] tb_dma: %0d records checked", cycle, records_checked);
    end_test("record sizes");
  endtask

  task automatic test_page_cross();
    begin_test("commands across 4 KB boundaries");
    set_knobs(80, 5, 30);
    for (int i = 0; i < 24; i++) begin
      longint unsigned addr;
      addr = 64'h0010_0000 + longint'(i) * 3 * PageBytes - longint'($urandom_range(600, 1));
      push_read(i % NumStreams, 4'(i), addr, $urandom_range(9000, 200), $urandom_range(32, 1));
    end
    for (int i = 0; i < 8; i++) begin
      push_write(4'(i), 64'h0080_0000 + longint'(i) * 4 * PageBytes - longint'($urandom_range(20, 1
                 )) * 32, $urandom_range(80, 20));
    end
    wait_idle("page crossing");
    check_writes();
    end_test("page crossing");
  endtask

  task automatic test_outstanding();
    int reads;
    begin_test("16 bursts outstanding under backpressure");

    // Fill the tracker with short bursts against a slow memory
    set_knobs(100, 150, 150);
    rd_outstanding_max = 0;
    for (int i = 0; i < 48; i++) begin
      push_read(i % NumStreams, 4'(i % 16), 64'h0020_0000 + longint'(i) * 128, 64, 16);
    end
    wait_idle("short bursts");
    $display("[%0d] tb_dma: at most %0d reads outstanding", cycle, rd_outstanding_max);
    if (rd_outstanding_max != MaxOutstanding) begin
      fail($sformatf("peak of %0d reads outstanding, expected 16", rd_outstanding_max));
    end

    // Mix reads and writes with backpressure on every channel
    set_knobs(60, 20, 200);
    reads = 0;
    for (int i = 0; i < 64; i++) begin
      int rec_bytes;
      rec_bytes = $urandom_range(32, 1);
      push_read(i % NumStreams, 4'(i % 16),
                64'h0040_0000 + longint'(i) * 8192 + longint'($urandom_range(4095, 0)),
                $urandom_range(3000, 1), rec_bytes);
      reads++;
      if (i % 4 == 0) begin
        push_write(4'(i % 16), 64'h00C0_0000 + longint'(i) * 4096 + longint'($urandom_range(64, 0
                   )) * 32, $urandom_range(40, 1));
      end
      if (i % 16 == 15) push_status(4'(i % 16), 64'h00F0_0000 + longint'(i) * 32);
    end
    wait_idle("mixed traffic");
    check_writes();
    $display("[%0d] tb_dma: %0d reads, %0d records checked", cycle, reads, records_checked);
    end_test("outstanding bursts and backpressure");
  endtask

  task automatic test_writes();
    begin_test("writes with strobes and status records");
    set_knobs(70, 5, 60);
    for (int i = 0; i < 40; i++) begin
      push_write(4'(i % 3), 64'h0100_0000 + longint'(i) * 4096 + longint'($urandom_range(63, 0
                 )) * 32, $urandom_range(50, 1));
      if (i % 5 == 4) push_status(4'(i % 3), 64'h0180_0000 + longint'(i) * 64);
    end
    wait_idle("writes");
    $display("[%0d] tb_dma: %0d W beats on the bus", cycle, w_log.size());
    check_writes();
    end_test("writes");
  endtask

  task automatic test_read_error();
    int bursts;
    begin_test("SLVERR mid-burst on a read while another job runs");
    set_knobs(75, 20, 80);
    job_may_fail[3] = 1'b1;

    // Start jobs 3 and 5 on every stream
    for (int i = 0; i < 3; i++) begin
      push_read(int'(RdSample), 4'd3, 64'h0200_0000 + longint'(i) * 1024 + 8, 768, 16);
      push_read(int'(RdPrior), 4'd3, 64'h0201_0000 + longint'(i) * 1024, 768, 16);
      push_read(int'(RdChannel), 4'd5, 64'h0202_0000 + longint'(i) * 1024, 800, 32);
      push_read(int'(RdGroup), 4'd5, 64'h0203_0000 + longint'(i) * 64, 64, 8);
      push_read(int'(RdSample), 4'd5, 64'h0204_0000 + longint'(i) * 1024 + 4, 768, 16);
    end
    push_write(4'd5, 64'h0205_0000, 40);
    rd_err_inject[(64'h0200_0000+8)/32+20] = AxiRespSlverr;
    wait_error(4'd3);

    // Remaining work of job 3 is poisoned and stays off the bus
    for (int k = 0; k < NumStreams; k++) begin
      push_read(k, 4'd3, 64'h0210_0000 + longint'(k) * 4096 + 12, 500, 12, 1'b1);
    end
    push_write(4'd3, 64'h0211_0000, 37, 1'b1);
    push_write(4'd5, 64'h0212_0000, 20);
    push_read(int'(RdChannel), 4'd5, 64'h0213_0000, 640, 32);
    wait_idle("read error");
    check_writes();

    // Report once with the failing burst address
    if (err_log.size() != 1 || rd_err_hits.size() != 1) begin
      fail($sformatf("%0d error reports for %0d failing beats", err_log.size(), rd_err_hits.size()
           ));
    end else if (!err_log[0].rd_err || err_log[0].jseq != 4'd3 || err_log[0].addr != rd_err_hits[0])
    begin
      fail($sformatf(
           "error report job %0d address %h, expected job 3 address %h",
           err_log[0].jseq,
           err_log[0].addr,
           rd_err_hits[0]
           ));
    end
    bursts = count_bursts(ar_log, 64'h0210_0000, 4 * PageBytes);
    if (bursts != 0) fail($sformatf("%0d read bursts of a poisoned job", bursts));
    bursts = count_bursts(aw_log, 64'h0211_0000, 37 * 32);
    if (bursts != 0) fail($sformatf("%0d write bursts of a poisoned job", bursts));
    $display("[%0d] tb_dma: %0d poisoned records", cycle, records_poisoned);

    // The status write goes out, then the sequence number starts clean
    push_status(4'd3, 64'h0214_0000);
    wait_idle("status after read error");
    check_writes();
    job_may_fail[3] = 1'b0;
    for (int k = 0; k < NumStreams; k++) seen_poison[k][3] = 1'b0;
    push_read(int'(RdSample), 4'd3, 64'h0215_0000 + 20, 400, 16);
    push_write(4'd3, 64'h0216_0000, 5);
    wait_idle("job reuse");
    check_writes();
    end_test("read error");
  endtask

  task automatic test_write_error();
    int bursts;
    int zero_beats;
    int early_beats;
    int unsigned error_cycle;
    longint unsigned open_first;
    longint unsigned open_last;
    begin_test("DECERR on a write response while another job runs");
    set_knobs(80, 100, 150);
    job_may_fail[7] = 1'b1;

    // Stall W after the failing burst, so that the next burst is open when the error is back
    wr_err_inject[64'h0300_0000/32] = AxiRespDecerr;
    w_stall_armed = 1'b1;
    push_write(4'd7, 64'h0300_0000, 48);
    push_read(int'(RdChannel), 4'd8, 64'h0302_0000, 2000, 32);
    push_read(int'(RdSample), 4'd7, 64'h0303_0000, 300, 16);
    wait_error(4'd7);
    error_cycle = err_log[0].cycle;
    bursts = count_bursts(aw_log, 64'h0300_0000 + 16 * 32, 32 * 32);
    $display("[%0d] tb_dma: %0d later bursts of job 7 open at the error", cycle, bursts);
    w_stall = 1'b0;

    push_write(4'd8, 64'h0301_0000, 20);
    push_write(4'd7, 64'h0304_0000, 30, 1'b1);
    push_read(int'(RdGroup), 4'd7, 64'h0305_0000, 128, 32, 1'b1);
    push_read(int'(RdSample), 4'd8, 64'h0306_0000 + 16, 512, 16);
    push_write(4'd8, 64'h0307_0000, 12);
    wait_idle("write error");

    // Expect the later beats of job 7 dropped, except a beat presented before the error
    open_first = 64'h0300_0000 / 32 + 16;
    open_last  = 64'h0300_0000 / 32 + 47;
    for (int i = 0; i < 32; i++) wr_checks[16+i].must_drop = 1'b1;
    foreach (w_log[i]) begin
      if (w_log[i].beat_index >= open_first && w_log[i].beat_index <= open_last &&
          w_log[i].shown <= error_cycle) begin
        int slot;
        slot = 16 + int'(w_log[i].beat_index - open_first);
        wr_checks[slot].must_drop = 1'b0;
      end
    end
    check_writes();

    if (err_log.size() != 1 || wr_err_hits.size() != 1) begin
      fail($sformatf(
           "%0d error reports for %0d failing responses", err_log.size(), wr_err_hits.size()));
    end else if (err_log[0].rd_err || err_log[0].jseq != 4'd7 || err_log[0].addr != wr_err_hits[0])
    begin
      fail($sformatf(
           "error report job %0d address %h, expected job 7 address %h",
           err_log[0].jseq,
           err_log[0].addr,
           wr_err_hits[0]
           ));
    end
    bursts = count_bursts(aw_log, 64'h0304_0000, 30 * 32);
    if (bursts != 0) fail($sformatf("%0d write bursts of a poisoned job", bursts));
    bursts = count_bursts(ar_log, 64'h0305_0000, 128);
    if (bursts != 0) fail($sformatf("%0d read bursts of a poisoned job", bursts));

    // Finish bursts opened before the error with empty strobes. Only the beat on the bus at
    // the error may keep its strobes, because W must not change before the handshake.
    zero_beats  = 0;
    early_beats = 0;
    foreach (w_log[i]) begin
      if (w_log[i].beat_index >= open_first && w_log[i].beat_index <= open_last) begin
        if (w_log[i].shown <= error_cycle) begin
          early_beats++;
        end else begin
          if (w_log[i].strb != '0) fail("beat after the error written with strobes");
          zero_beats++;
        end
      end
    end
    $display("[%0d] tb_dma: %0d beats with empty strobes after the error, %0d presented before it",
             cycle, zero_beats, early_beats);
    if (zero_beats == 0) fail("no open burst finished with empty strobes");
    if (early_beats > 1)
      fail($sformatf("%0d beats of the open burst left before the error", early_beats));

    push_status(4'd7, 64'h0308_0000);
    wait_idle("status after write error");
    check_writes();
    end_test("write error");
  endtask

  task automatic test_double_error();
    begin_test("DECERR read and SLVERR write in one job report once");
    set_knobs(70, 10, 40);
    job_may_fail[9] = 1'b1;
    push_write(4'd9, 64'h0400_0000, 64);
    push_read(int'(RdChannel), 4'd9, 64'h0401_0000, 1600, 32);
    push_read(int'(RdPrior), 4'd10, 64'h0402_0000, 1600, 16);
    push_write(4'd10, 64'h0403_0000, 24);
    wr_err_inject[64'h0400_0000/32+16] = AxiRespSlverr;
    rd_err_inject[64'h0401_0000/32+30] = AxiRespDecerr;
    wait_idle("double error");
    check_writes();
    if (err_log.size() != 1) fail($sformatf("%0d error reports, expected 1", err_log.size()));
    push_status(4'd9, 64'h0404_0000);
    wait_idle("status after double error");
    check_writes();
    end_test("double error");
  endtask

  task automatic test_status_error();
    begin_test("error response on a status write");
    set_knobs(100, 5, 10);
    push_status(4'd11, 64'h0500_0000);
    wr_err_inject[64'h0500_0000/32] = AxiRespSlverr;
    wait_idle("status error");
    wr_checks.delete();
    if (status_err_count != 1) fail($sformatf("%0d status errors reported", status_err_count));
    push_read(int'(RdGroup), 4'd11, 64'h0501_0000, 64, 32);
    wait_idle("after status error");
    end_test("status error");
  endtask

  typedef struct {
    logic [3:0] jseq;
    vol_wr_kind_e kind;
    longint unsigned addr;
    int beats;
    logic [1:0] resp;
  } pair_write_t;

  // Take a fresh job
  function automatic logic [3:0] take_job(ref logic [3:0] free_jobs[$], input bit may_fail);
    logic [3:0] jseq;
    jseq = free_jobs.pop_front();
    job_may_fail[jseq] = may_fail;
    err_seen[jseq] = 1'b0;
    for (int k = 0; k < NumStreams; k++) seen_poison[k][jseq] = 1'b0;
    return jseq;
  endfunction

  function automatic logic [1:0] pick_error();
    return chance(50) ? AxiRespSlverr : AxiRespDecerr;
  endfunction

  task automatic test_event_pairs();
    logic [3:0] free_jobs[$];
    logic [3:0] pending  [$];
    begin_test("read errors and write completions in the same cycle");
    exp_evt.delete();
    cmd_spans.delete();
    rd_err_job.delete();
    events_checked   = 0;
    same_cycle_pairs = 0;
    for (int j = 0; j < 16; j++) begin
      job_poisoned[j] = 1'b0;
      free_jobs.push_back(4'(j));
    end
    free_jobs.shuffle();
    evt_strict = 1'b1;
    pair_mode  = 1'b1;

    for (int round = 0; round <= PairRounds; round++) begin
      logic [3:0] closing[$];
      logic [3:0] clean[$];
      pair_write_t writes[$];
      longint unsigned rd_base;
      longint unsigned wr_base;
      int errors;
      int clean_jobs;
      int r_skew;
      int b_skew;
      int unsigned start;

      set_knobs($urandom_range(100, 60), $urandom_range(8, 2), $urandom_range(30, 8));
      r_valid_pct = 100;
      b_valid_pct = 100;
      rd_base = 64'h0900_0000 + longint'(round) * 64'h1_0000;
      wr_base = 64'h0980_0000 + longint'(round) * 64'h1_0000;

      // Close last round's poisoned jobs
      closing = pending;
      pending.delete();
      foreach (closing[i]) begin
        writes.push_back('{jseq: closing[i], kind: WrStatus,
                         addr: wr_base + 64'hF000 + longint'(i) * 32, beats: 1,
                         resp: chance(10) ? pick_error() : AxiRespOkay});
      end

      // Drain the final status writes
      if (round == PairRounds) begin
        pair_mode = 1'b0;
        foreach (writes[i]) begin
          cmd_spans.push_back('{jseq: writes[i].jseq, kind: WrStatus,
                              first_beat: writes[i].addr >> 5, last_beat: writes[i].addr >> 5});
          push_status(writes[i].jseq, writes[i].addr);
          if (writes[i].resp != AxiRespOkay) wr_err_inject[writes[i].addr>>5] = writes[i].resp;
        end
        wait_idle("last status writes");
        check_writes();
        foreach (closing[i]) free_jobs.push_back(closing[i]);
        break;
      end

      // Fail one read per job
      errors = $urandom_range(3, 1);
      for (int i = 0; i < errors; i++) begin
        logic [3:0] jseq;
        longint unsigned addr;
        longint unsigned error_beat;
        int bytes;
        jseq  = take_job(free_jobs, 1'b1);
        bytes = $urandom_range(96, 1);
        addr  = rd_base + longint'(i) * 64'h2000 + longint'($urandom_range(31, 0));
        if (chance(25)) addr += 64'h0FC0;
        error_beat =
            longint'($urandom_range(int'((addr + longint'(bytes) - 1) >> 5), int'(addr >> 5)));
        rd_err_inject[error_beat] = pick_error();
        rd_err_job[error_beat] = jseq;
        push_read($urandom_range(NumStreams - 1, 0), jseq, addr, bytes, $urandom_range(32, 1));
        pending.push_back(jseq);
      end

      // Add clean jobs' writes and reads
      clean_jobs = $urandom_range(2, 1);
      for (int i = 0; i < clean_jobs; i++) begin
        logic [3:0] jseq;
        longint unsigned addr;
        jseq = take_job(free_jobs, 1'b0);
        clean.push_back(jseq);
        addr = wr_base + 64'h4000 + longint'(i) * 64'h2000;
        if (chance(30)) addr += (128 - longint'($urandom_range(8, 1))) * 32;
        else addr += longint'($urandom_range(16, 0)) * 32;
        writes.push_back('{jseq: jseq, kind: WrLlr, addr: addr, beats: $urandom_range(20, 1),
                         resp: AxiRespOkay});
        if (chance(30)) begin
          writes.push_back('{jseq: jseq, kind: WrStatus,
                           addr: wr_base + 64'hE000 + longint'(i) * 32, beats: 1,
                           resp: AxiRespOkay});
        end
        if (chance(50)) begin
          addr = rd_base + 64'h8000 + longint'(i) * 64'h1000 + longint'($urandom_range(63, 0));
          push_read($urandom_range(NumStreams - 1, 0), jseq, addr, $urandom_range(128, 1),
                    $urandom_range(32, 1));
        end
      end

      // Fail a single-burst LLR write
      if (chance(35)) begin
        logic [3:0] jseq;
        jseq = take_job(free_jobs, 1'b1);
        writes.push_back('{jseq: jseq, kind: WrLlr, addr: wr_base + 64'hC000,
                         beats: $urandom_range(16, 1), resp: pick_error()});
        pending.push_back(jseq);
      end

      // Issue writes in random order
      writes.shuffle();
      foreach (writes[i]) begin
        cmd_spans.push_back('{jseq: writes[i].jseq, kind: writes[i].kind,
                            first_beat: writes[i].addr >> 5,
                            last_beat: (writes[i].addr >> 5) + longint'(writes[i].beats) - 1});
        if (writes[i].kind == WrStatus) push_status(writes[i].jseq, writes[i].addr);
        else push_write(writes[i].jseq, writes[i].addr, writes[i].beats);
        if (writes[i].resp != AxiRespOkay) wr_err_inject[writes[i].addr>>5] = writes[i].resp;
      end

      // Release held beat and response
      start = cycle;
      while (!(r_held && b_held)) begin
        @(posedge clk);
        if (cycle - start > 5000) begin
          fail($sformatf("round %0d: no error beat and response held together", round));
          break;
        end
      end
      repeat (24) @(posedge clk);
      r_skew = $urandom_range(3, 0);
      b_skew = chance(60) ? r_skew : $urandom_range(3, 0);
      r_free_at = cycle + 2 + r_skew;
      b_free_at = cycle + 2 + b_skew;
      wait_idle("event pairs");
      r_free_at = '1;
      b_free_at = '1;
      check_writes();

      // Check nothing left open
      if (exp_evt.size() != 0) begin
        string first;
        first = evt_text(exp_evt[0].evt);
        fail($sformatf("round %0d: %0d events missing, first %s", round, exp_evt.size(), first));
        exp_evt.delete();
      end
      if (cmd_spans.size() != 0 || rd_err_job.size() != 0) begin
        fail($sformatf(
             "round %0d: %0d writes and %0d error beats left",
             round,
             cmd_spans.size(),
             rd_err_job.size()
             ));
        cmd_spans.delete();
        rd_err_job.delete();
      end
      if (round % 8 == 7) begin
        $display("[%0d] tb_dma: round %0d, %0d events checked, %0d same-cycle pairs", cycle,
                 round + 1, events_checked, same_cycle_pairs);
      end
      foreach (clean[i]) free_jobs.push_back(clean[i]);
      foreach (closing[i]) free_jobs.push_back(closing[i]);

      // Stop after a failed round
      if (fails != test_fails) begin
        $display("[%0d] tb_dma: stopping after round %0d", cycle, round + 1);
        break;
      end
    end

    evt_strict = 1'b0;
    pair_mode  = 1'b0;
    $display("[%0d] tb_dma: %0d events checked, %0d same-cycle pairs", cycle, events_checked,
             same_cycle_pairs);
    if (same_cycle_pairs < PairRounds / 2) begin
      fail($sformatf("only %0d same-cycle pairs in %0d rounds", same_cycle_pairs, PairRounds));
    end
    end_test("same-cycle events");
  endtask

  task automatic test_pace();
    int unsigned span;
    begin_test("sample and prior streams at 4 cycles per RE, 100-cycle latency");
    set_knobs(100, 100, 100);
    pace_stalls = 0;
    for (int k = 0; k < NumStreams; k++) pace_records[k] = 0;
    pace_mode = 1'b1;
    for (int chunk = 0; chunk < 12; chunk++) begin
      push_read(int'(RdSample), 4'd12, 64'h0600_0000 + longint'(chunk) * 768, 768, 16);
      push_read(int'(RdPrior), 4'd12, 64'h0610_0000 + longint'(chunk) * 768, 768, 16);
    end
    wait_idle("paced streams");
    pace_mode = 1'b0;
    span = pace_last[RdSample] - pace_first[RdSample];
    $display("[%0d] tb_dma: %0d records in %0d cycles, %0d stalls", cycle, pace_records[RdSample],
             span, pace_stalls);
    if (pace_stalls != 0)
      fail($sformatf("%0d consumer stalls after the first record", pace_stalls));
    end_test("paced streams");
  endtask

  task automatic test_full_rate();
    int unsigned span;
    begin_test("one record per cycle per stream");
    set_knobs(100, 10, 10);
    for (int k = 0; k < NumStreams; k++) begin
      rate_records[k] = 0;
      push_read(k, 4'd13, 64'h0680_0000 + longint'(k) * 65536 + 5, 16384, k == 0 ? 32 : 8 * k);
      wait_idle("full rate");
      span = rate_last[k] - rate_first[k] + 1;
      $display("[%0d] tb_dma: stream %0d took %0d records in %0d cycles", cycle, k,
               rate_records[k], span);
      if (span > rate_records[k] + rate_records[k] / 16 + 32) begin
        fail($sformatf("stream %0d below one record per cycle", k));
      end
    end
    end_test("full rate");
  endtask

  task automatic test_reset();
    begin_test("reset in mid-traffic, then a clean command");
    set_knobs(70, 20, 100);
    for (int i = 0; i < 16; i++) begin
      push_read(i % NumStreams, 4'(i), 64'h0700_0000 + longint'(i) * 4096 + 5, 3000, 24);
    end
    for (int i = 0; i < 6; i++) push_write(4'(i), 64'h0710_0000 + longint'(i) * 4096, 48);
    repeat (300) @(posedge clk);
    if (ar_q.size() == 0 && aw_q.size() == 0 && b_q.size() == 0) fail("no traffic at reset");
    $display("[%0d] tb_dma: reset with %0d reads and %0d writes open", cycle, ar_q.size(),
             aw_q.size() + b_q.size());

    // Drop everything open, as the memory is reset with the block
    #3 rst_n = 1'b0;
    for (int k = 0; k < NumStreams; k++) begin
      rd_drv_q[k].delete();
      exp_q[k].delete();
    end
    wr_drv_q.delete();
    stat_drv_q.delete();
    beat_drv_q.delete();
    wr_open.delete();
    wr_checks.delete();
    repeat (3) @(posedge clk);
    #3 rst_n = 1'b1;

    // Present commands in the first cycle after reset
    push_read(int'(RdSample), 4'd2, 64'h0720_0000 + 3, 333, 20);
    push_read(int'(RdGroup), 4'd2, 64'h0721_0000, 64, 32);
    push_write(4'd2, 64'h0722_0000, 9);
    push_status(4'd2, 64'h0723_0000);
    wait_idle("after reset");
    check_writes();
    end_test("reset");
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------

  initial begin
    rst_n  = 1'b0;
    cycle  = 0;
    fails  = 0;
    passed = 0;
    failed = 0;
    repeat (5) @(posedge clk);
    #3 rst_n = 1'b1;
    repeat (2) @(posedge clk);

    test_record_sizes();
    test_page_cross();
    test_outstanding();
    test_writes();
    test_read_error();
    test_write_error();
    test_double_error();
    test_status_error();
    test_event_pairs();
    test_pace();
    test_full_rate();
    test_reset();

    $display("tb_dma: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_dma: failures");
    $finish;
  end

endmodule
