// AXI4 memory slave model

module vol_tb_axi_mem
  import vol_pkg::*;
  import vol_tb_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  vol_axi_req_t req_i,
    output vol_axi_rsp_t rsp_o
);

  typedef struct {
    longint unsigned addr;
    int unsigned len;
    int unsigned beat;
    longint unsigned due;
    int unsigned err_beat;  // beat index that returns an error, or 16 for none
    logic [1:0] err_resp;
  } read_burst_t;

  typedef struct {
    longint unsigned addr;
    int unsigned len;
    int unsigned beat;
  } write_burst_t;

  typedef struct {
    logic [DataW-1:0] data;
    logic [StrbW-1:0] strb;
    logic last;
    longint unsigned when;
  } write_beat_t;

  typedef struct {
    longint unsigned addr;
    logic [1:0] resp;
    longint unsigned due;
    bit status;
  } write_resp_t;

  read_burst_t     read_queue       [$];
  write_burst_t    aw_queue         [$];
  write_beat_t     w_queue          [$];
  write_resp_t     b_queue          [$];
  write_burst_t    write_current;
  bit              write_active;
  longint unsigned read_free;
  longint unsigned write_free;

  // Write channel order since reset, counted in bursts
  int unsigned     aw_accepted;
  int unsigned     w_first_accepted;
  int unsigned     w_done;
  bit              w_seen;
  int unsigned     b_accepted;

  vol_tb_rng       rng = new(1);

  // Check one address request against the bus rules
  function automatic void check_request(string channel, logic [AddrW-1:0] addr, logic [7:0] len,
                                        logic [2:0] size, logic [1:0] burst, logic [AxiIdW-1:0] id,
                                        logic [3:0] cache, logic [2:0] prot);
    if (len > 8'd15) protocol_error($sformatf("%s len %0d above 15 at %h", channel, len, addr));
    if (size != 3'd5) protocol_error($sformatf("%s size %0d at %h", channel, size, addr));
    if (burst != AxiBurstIncr)
      protocol_error($sformatf("%s burst %0d at %h", channel, burst, addr));
    if (addr[4:0] != 0) protocol_error($sformatf("%s unaligned address %h", channel, addr));
    if (int'(addr[11:0]) + (int'(len) + 1) * 32 > 4096)
      protocol_error($sformatf("%s burst at %h, len %0d crosses 4 KB", channel, addr, len));
    if (id != 0 || cache != 0 || prot != 0)
      protocol_error($sformatf("%s id %0d cache %0d prot %0d", channel, id, cache, prot));
  endfunction

  function automatic bit overlaps(longint unsigned addr, int unsigned len, longint unsigned lo,
                                  longint unsigned hi);
    int unsigned bytes = 32 * (len + 1);
    longint unsigned end_addr = addr + 64'(bytes);
    return addr < hi && end_addr > lo;
  endfunction

  function automatic longint unsigned latency();
    int unsigned span = mem_cfg.latency_max - mem_cfg.latency_min + 1;
    int unsigned pick = rng.next() % span;
    if (mem_cfg.fixed) return 64'(mem_cfg.fixed_latency);
    pick += mem_cfg.latency_min;
    return 64'(pick);
  endfunction

  // Find the region of a written byte
  function automatic int region_of(longint unsigned addr);
    foreach (regions[i]) begin
      if (addr >= regions[i].lo && addr < regions[i].hi) return i;
    end
    return -1;
  endfunction

  // Apply one write beat to the memory image
  function automatic void write_beat(longint unsigned addr, write_beat_t beat);
    for (int i = 0; i < StrbW; i++) begin
      if (beat.strb[i]) begin
        longint unsigned byte_addr = addr + longint'(i);
        int region = region_of(byte_addr);
        vol_mem_wr(byte_addr, beat.data[8*i+:8]);
        if (write_count.exists(byte_addr)) write_count[byte_addr]++;
        else write_count[byte_addr] = 1;
        if (region >= 0) begin
          if (regions[region].first_write == 0) regions[region].first_write = cycle;
          regions[region].last_write = cycle;
        end
        if (region < 0) begin
          stray_writes++;
          if (stray_first == "")
            stray_first = $sformatf(
                "byte %h written outside every job area at cycle %0d", byte_addr, cycle
            );
        end else if (wr_err.fired && !regions[region].status &&
                     byte_addr >= wr_err.lo && byte_addr < wr_err.hi &&
                     beat.when > wr_err.fire_cycle + 8) begin
          late_writes++;
        end
      end
    end
  endfunction

  // Match write data to write addresses in order
  function automatic void drain_writes();
    while (w_queue.size() > 0 && (write_active || aw_queue.size() > 0)) begin
      write_beat_t beat;
      if (!write_active) begin
        write_current = aw_queue.pop_front();
        write_active  = 1;
      end
      beat = w_queue.pop_front();
      write_beat(write_current.addr + 32 * write_current.beat, beat);
      if (beat.last != (write_current.beat == write_current.len))
        protocol_error($sformatf(
                       "WLAST %0d on beat %0d of burst at %h, len %0d",
                       beat.last,
                       write_current.beat,
                       write_current.addr,
                       write_current.len
                       ));
      if (write_current.beat == write_current.len) begin
        write_resp_t resp;
        resp.addr   = write_current.addr;
        resp.resp   = AxiRespOkay;
        resp.status = 0;
        foreach (regions[i]) begin
          if (regions[i].status && write_current.addr == regions[i].lo) resp.status = 1;
        end
        if (wr_err.armed && !resp.status && overlaps(
                write_current.addr, write_current.len, wr_err.lo, wr_err.hi
            )) begin
          if (wr_err.skip > 0) begin
            wr_err.skip--;
          end else begin
            resp.resp = wr_err.resp;
            wr_err.armed = 0;
            wr_err.burst_addr = write_current.addr;
          end
        end
        if (resp.status && st_err.armed && overlaps(
                write_current.addr, write_current.len, st_err.lo, st_err.hi
            )) begin
          resp.resp = st_err.resp;
          st_err.armed = 0;
          st_err.fired = 1;
          st_err.burst_addr = write_current.addr;
          st_err.fire_cycle = cycle;
        end
        resp.due = cycle + latency();
        if (mem_cfg.fixed && mem_cfg.write_latency != 0)
          resp.due = cycle + 64'(mem_cfg.write_latency);
        if (mem_cfg.write_extra_max > 0) begin
          int unsigned extra;
          extra = rng.next() % (mem_cfg.write_extra_max - mem_cfg.write_extra_min + 1);
          resp.due += 64'(mem_cfg.write_extra_min + extra);
        end
        if (resp.due < write_free) resp.due = write_free;
        write_free = resp.due + 1;
        b_queue.push_back(resp);
        write_active = 0;
      end else begin
        write_current.beat++;
      end
    end
  endfunction

  function automatic logic [DataW-1:0] read_data(longint unsigned addr);
    logic [DataW-1:0] data;
    for (int i = 0; i < StrbW; i++) data[8*i+:8] = vol_mem_rd(addr + longint'(i));
    return data;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_queue.delete();
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      write_active = 0;
      read_free = 0;
      write_free = 0;
      aw_accepted = 0;
      w_first_accepted = 0;
      w_done = 0;
      w_seen = 0;
      b_accepted = 0;
      reads_outstanding = 0;
      write_beats_open = 0;
      write_bursts_open = 0;
      rsp_o <= '0;
    end else begin
      vol_axi_rsp_t next;
      int unsigned  draw_ar;
      int unsigned  draw_aw;
      int unsigned  draw_w;
      int unsigned  draw_r;
      int unsigned  draw_b;
      int unsigned  aw_presented;
      int unsigned  w_presented;
      int unsigned  presented;

      if (mem_reseed) begin
        rng = new(mem_cfg.seed);
        mem_reseed = 0;
      end

      // Draw the same count every cycle so that timing depends on the cycle alone
      draw_ar = rng.next() % 100;
      draw_aw = rng.next() % 100;
      draw_w = rng.next() % 100;
      draw_r = rng.next() % 100;
      draw_b = rng.next() % 100;
      next = rsp_o;

      // Accept read address
      if (req_i.ar_valid && rsp_o.ar_ready) begin
        read_burst_t burst;
        check_request("AR", req_i.ar_addr, req_i.ar_len, req_i.ar_size, req_i.ar_burst, req_i.ar_id,
                      req_i.ar_cache, req_i.ar_prot);
        burst.addr = req_i.ar_addr;
        burst.len = 32'(req_i.ar_len);
        burst.beat = 0;
        burst.err_beat = 16;
        burst.err_resp = AxiRespOkay;
        if (rd_err.armed && overlaps(burst.addr, burst.len, rd_err.lo, rd_err.hi)) begin
          if (rd_err.skip > 0) begin
            rd_err.skip--;
          end else begin
            burst.err_beat = rd_err.beat > burst.len ? burst.len : rd_err.beat;
            burst.err_resp = rd_err.resp;
            rd_err.burst_len = burst.len;
            rd_err.armed = 0;
            rd_err.fired = 1;
            rd_err.burst_addr = burst.addr;
            rd_err.fire_cycle = cycle;
          end
        end
        burst.due = cycle + latency();
        if (burst.due < read_free) burst.due = read_free;
        read_free = burst.due + 64'(burst.len) + 1;
        read_queue.push_back(burst);
        reads_outstanding++;
        trace_add(1, req_i.ar_addr ^ 64'(req_i.ar_len));
      end

      // Return read data
      if (rsp_o.r_valid && req_i.r_ready) begin
        trace_add(2, 0);
        if (read_queue[0].beat == read_queue[0].len) begin
          void'(read_queue.pop_front());
          reads_outstanding--;
        end else begin
          read_queue[0].beat++;
        end
        next.r_valid = 0;
      end
      if (!next.r_valid && read_queue.size() > 0 && read_queue[0].due <= cycle &&
          (mem_cfg.fixed || draw_r < mem_cfg.valid_percent)) begin
        read_burst_t burst;
        bit failing;
        burst = read_queue[0];
        failing = burst.beat == burst.err_beat;
        next.r_valid = 1;
        next.r_id = '0;
        next.r_last = burst.beat == burst.len;
        next.r_resp = failing ? burst.err_resp : AxiRespOkay;
        next.r_data = failing ? {8{32'hDEAD_BEEF}} : read_data(burst.addr + 32 * burst.beat);
      end

      // Check the order of the write channels
      if (req_i.w_valid && !w_seen && w_done > aw_accepted + 1)
        protocol_error($sformatf(
                       "first beat of write burst %0d presented with %0d addresses accepted",
                       w_done,
                       aw_accepted
                       ));
      aw_presented = aw_accepted + (req_i.aw_valid ? 1 : 0);
      w_presented = w_done + (w_seen || req_i.w_valid ? 1 : 0);
      presented = aw_presented > w_presented ? aw_presented : w_presented;
      if (presented > b_accepted + 8)
        protocol_error($sformatf("%0d write bursts outstanding", presented - b_accepted));

      // Accept write address and data
      if (req_i.aw_valid && rsp_o.aw_ready) begin
        write_burst_t burst;
        check_request("AW", req_i.aw_addr, req_i.aw_len, req_i.aw_size, req_i.aw_burst, req_i.aw_id,
                      req_i.aw_cache, req_i.aw_prot);
        burst.addr = req_i.aw_addr;
        burst.len  = 32'(req_i.aw_len);
        burst.beat = 0;
        aw_queue.push_back(burst);
        if (wr_err.fired && req_i.aw_addr >= wr_err.lo && req_i.aw_addr < wr_err.hi &&
            cycle > wr_err.fire_cycle) begin
          late_addresses++;
        end
        write_bursts_open++;
        write_bursts_total++;
        if (mem_cfg.aw_after_w) write_bursts_held++;
        if (aw_accepted < w_first_accepted) aw_after_data++;
        aw_accepted++;
        trace_add(3, req_i.aw_addr ^ 64'(req_i.aw_len));
      end
      if (req_i.w_valid && rsp_o.w_ready) begin
        write_beat_t beat;
        beat.data = req_i.w_data;
        beat.strb = req_i.w_strb;
        beat.last = req_i.w_last;
        beat.when = cycle;
        w_queue.push_back(beat);
        if (write_beats_open == 0) w_first_accepted++;
        write_beats_open = req_i.w_last ? 0 : write_beats_open + 1;
        trace_add(4, 64'(req_i.w_strb));
      end
      drain_writes();

      // Note the first WVALID of each write burst
      if (req_i.w_valid) begin
        if (rsp_o.w_ready && req_i.w_last) begin
          w_done++;
          w_seen = 0;
        end else begin
          w_seen = 1;
        end
      end

      // Return write responses
      if (rsp_o.b_valid && req_i.b_ready) begin
        write_resp_t resp;
        resp = b_queue.pop_front();
        write_bursts_open--;
        b_accepted++;
        if (resp.resp != AxiRespOkay && !wr_err.fired) begin
          wr_err.fired = 1;
          wr_err.fire_cycle = cycle;
        end
        if (resp.status) begin
          status_done_addr.push_back(resp.addr);
          status_done_cycle.push_back(cycle);
        end
        trace_add(5, 0);
        next.b_valid = 0;
      end
      if (!next.b_valid && b_queue.size() > 0 && b_queue[0].due <= cycle &&
          (mem_cfg.b_percent != 0 ? draw_b < mem_cfg.b_percent :
           (mem_cfg.fixed || draw_b < mem_cfg.valid_percent))) begin
        next.b_valid = 1;
        next.b_id = '0;
        next.b_resp = b_queue[0].resp;
      end

      // Drive ready signals for the next cycle
      next.ar_ready = read_queue.size() < 32 && (mem_cfg.fixed || draw_ar < mem_cfg.ready_percent);
      // A held AWREADY follows the first WVALID of its burst one cycle later at the earliest
      next.aw_ready = aw_queue.size() < 32 && (mem_cfg.fixed || draw_aw < mem_cfg.ready_percent) &&
          (!mem_cfg.aw_after_w || aw_accepted < w_done + 32'(w_seen));
      next.w_ready = w_queue.size() < 64 && (mem_cfg.fixed || draw_w < mem_cfg.ready_percent);
      rsp_o <= next;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

  ap_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_i.ar_valid && !rsp_o.ar_ready |=> req_i.ar_valid &&
                   $stable(
      {req_i.ar_addr, req_i.ar_len, req_i.ar_size, req_i.ar_burst, req_i.ar_id}
  ))
  else protocol_error("AR valid or payload changed before ready");

  ap_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_i.aw_valid && !rsp_o.aw_ready |=> req_i.aw_valid &&
                   $stable(
      {req_i.aw_addr, req_i.aw_len, req_i.aw_size, req_i.aw_burst, req_i.aw_id}
  ))
  else protocol_error("AW valid or payload changed before ready");

  ap_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_i.w_valid && !rsp_o.w_ready |=> req_i.w_valid &&
                   $stable(
      {req_i.w_data, req_i.w_strb, req_i.w_last}
  ))
  else protocol_error("W valid or payload changed before ready");

  ap_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {req_i.ar_valid, req_i.aw_valid, req_i.w_valid, req_i.r_ready, req_i.b_ready}
  ))
  else protocol_error("unknown valid or ready");

endmodule
