// Back-end bench stimulus

package tb_back_pkg;

  import vol_pkg::*;
  import vol_trellis_pkg::*;

  // Per-RE results of the matched filter with the estimate's factors
  typedef struct packed {
    vol_re_hdr_t re;
    vol_grp_const_t gconst;
    vol_factor_t [MaxOrders-1:0] fac;
    logic [MaxLayers-1:0] erase;
    vol_order_sol_t [MaxOrders-1:0] sol;
    logic [MaxOrders-1:0][MetricW-1:0] quad;
  } tb_sol_t;

  typedef logic [MaxLayers-1:0][1:0][MaxLevels-1:0][MetricW-1:0] tb_cost_t;
  typedef logic [SliceOrders-1:0][1:0][MaxLevels-2:0][ZW-1:0] tb_slice_t;

  // Everything the back end reads of one RE, before it is split into lines and a record
  typedef struct packed {
    tb_sol_t   sol;
    tb_cost_t  cost;
    tb_slice_t slice;
  } tb_re_t;

  // Purge threshold of every ordering: the quadratic part and the costs at the nearest labels
  function automatic logic [MaxOrders-1:0][MetricW-1:0] purge_thresholds(tb_re_t value);
    logic [MaxOrders-1:0][MetricW-1:0] threshold;
    logic [2:0] nt;
    vol_mod_e modulation;
    logic [1:0][LevelW-1:0] levels;
    longint sum;
    nt = value.sol.re.tok.job.nt;
    modulation = value.sol.re.tok.job.modulation;
    for (int t = 0; t < MaxOrders; t++) begin
      sum = longint'(value.sol.quad[t]);
      for (int d = 0; d < int'(nt); d++) begin
        levels = label_levels(value.sol.sol[t].nearest[d], modulation);
        for (int axis = 0; axis < 2; axis++) begin
          sum += longint'(value.cost[order_layer(nt, OrderW'(t), 2'(d))][axis][levels[axis]]);
        end
      end
      threshold[t] = (sum > longint'(MetricMax)) ? MetricMax : MetricW'(sum);
    end
    return threshold;
  endfunction

  // Record of an RE whose tables are in store slot SLOT
  function automatic vol_re_cost_t record_of(tb_re_t value, int slot);
    vol_re_cost_t record;
    record = '0;
    record.re = value.sol.re;
    record.erase = value.sol.erase;
    record.slot = TabSlotW'(slot);
    record.k_out = value.sol.gconst.k_out;
    for (int t = 0; t < MaxOrders; t++) begin
      record.c[t] = value.sol.sol[t].c;
    end
    for (int t = 0; t < SliceOrders; t++) begin
      record.z0[t] = value.sol.sol[t].z0;
    end
    record.threshold = purge_thresholds(value);
    return record;
  endfunction

  // RE whose lines are on their way, and its record
  class staged_re;
    vol_re_cost_t record;
    int writes_left;
  endclass

  // Writes the table lines of REs into the trellis contexts and the sweep store,
  // each into a free slot, and releases a record once its last line is out
  class tab_writer;
    staged_re staged_q[$];
    vol_tab_line_t line_q[$];
    staged_re line_owner[$];
    vol_tab_slice_t slice_q[$];
    staged_re slice_owner[$];
    int drive_used = 0;
    int sweep_used = 0;
    int drive_ptr = 0;
    int sweep_ptr = 0;

    function bit room(bit trellis);
      return trellis ? drive_used < TrContexts : sweep_used < TabSlots;
    endfunction

    function int size();
      return staged_q.size();
    endfunction

    // Queue the lines of an RE, then its record
    function void stage(tb_re_t value, bit trellis);
      staged_re entry;
      vol_tab_line_t line;
      vol_tab_slice_t slice;
      vol_tr_step_t info;
      logic [2:0] nt;
      int slot;
      int lines;
      entry = new();
      nt = value.sol.re.tok.job.nt;
      if (trellis) begin
        slot = drive_ptr;
        drive_ptr = (drive_ptr + 1) % TrContexts;
        drive_used++;
        lines = (int'(step_count(nt)) + 1) / 2;
      end else begin
        slot = sweep_ptr;
        sweep_ptr = (sweep_ptr + 1) % TabSlots;
        sweep_used++;
        lines = int'(nt);
      end
      entry.record = record_of(value, slot);
      entry.writes_left = 0;
      for (int index = 0; index < lines; index++) begin
        line = '0;
        line.dest = trellis ? TabDrive : TabSweep;
        line.slot = TabSlotW'(slot);
        line.index = TabIndexW'(index);
        line.cost_valid = index < int'(nt);
        line.cost = line.cost_valid ? value.cost[index%MaxLayers] : '0;
        if (trellis) begin
          for (int half = 0; half < 2; half++) begin
            info = step_info(nt, TrStepW'(2 * index + half));
            line.diag[half] = value.sol.fac[info.order].l_diag[info.depth];
            for (int q = 0; q < TrParts; q++) begin
              if (info.out_valid[q]) begin
                line.fac[half][q] =
                    factor_at(value.sol.fac[info.out_order[q]].l_off, info.out_row[q], info.depth);
              end
              if (q >= 2 && info.out_rebuild[q]) begin
                line.fac[half][q+2] = factor_at(value.sol.fac[info.out_order[q]].l_off,
                                                info.out_row[q], info.depth - 2'd1);
              end
            end
          end
        end else begin
          line.diag[0] = value.sol.fac[index].l_diag[0];
          line.diag[1] = value.sol.fac[index].l_diag[1];
          line.fac[0][0] = value.sol.fac[index].l_off[0];
          line.dfe = value.sol.fac[index].dfe;
        end
        line_q.push_back(line);
        line_owner.push_back(entry);
        entry.writes_left++;
      end
      if (!trellis) begin
        for (int order = 0; order < SliceOrders; order++) begin
          slice.slot = TabSlotW'(slot);
          slice.order = order[0];
          slice.threshold = value.slice[order];
          slice_q.push_back(slice);
          slice_owner.push_back(entry);
          entry.writes_left++;
        end
      end
      staged_q.push_back(entry);
    endfunction

    // Record at the head whose writes were all out before this cycle, or null
    function staged_re ready_head();
      if (staged_q.size() != 0 && staged_q[0].writes_left == 0) return staged_q[0];
      return null;
    endfunction

    function void pop_head();
      void'(staged_q.pop_front());
    endfunction

    // Line and slice item of the next cycle
    function void next(output bit line_valid, output vol_tab_line_t line, output bit slice_valid,
                       output vol_tab_slice_t slice);
      staged_re owner;
      line_valid = line_q.size() != 0;
      line = '0;
      if (line_valid) begin
        line  = line_q.pop_front();
        owner = line_owner.pop_front();
        owner.writes_left--;
      end
      slice_valid = slice_q.size() != 0;
      slice = '0;
      if (slice_valid) begin
        slice = slice_q.pop_front();
        owner = slice_owner.pop_front();
        owner.writes_left--;
      end
    endfunction

    // Take back the slots that the units have freed
    function void free(bit ctx_free, bit sweep_free);
      if (ctx_free) drive_used--;
      if (sweep_free) sweep_used--;
    endfunction
  endclass

endpackage
