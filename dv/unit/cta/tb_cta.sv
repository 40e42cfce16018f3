// Unit testbench of gsc_cta against a placement, barrier and report model
module tb_cta
  import gsc_pkg::*;
#(
    parameter bit Reduced = 1'b0
);

  timeunit 1ns; timeprecision 1ps;

  localparam gsc_cfg_t Cfg = Reduced ? GscReducedCfg : GscFullCfg;
  localparam int NS = Cfg.num_slices;
  localparam int WPS = Cfg.warps_per_slice;
  localparam int Granules = Cfg.smem_bytes / SmemGranule;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic cta_valid;
  logic cta_ready;
  cta_desc_t cta_desc;
  logic done_valid;
  logic done_ready;
  done_t done;
  policy_t policy;
  logic quiesce;
  logic abort;
  logic abort_done;
  warp_init_t warp_init;
  cta_info_t [MaxCtas-1:0] cta_info;
  rf_clear_t [MaxSlices-1:0] rf_clear;
  logic [MaxSlices-1:0] rf_clear_done;
  smem_clear_t smem_clear;
  logic smem_clear_done;
  logic inv_req;
  logic inv_done;
  bar_arrive_t bar_arrive;
  kill_t bar_release;
  exit_evt_t [MaxSlices-1:0] exit_evt;
  fault_t [1:0] fault;
  logic [MaxCtas-1:0] kill_req;
  kill_t kill;
  kill_t kill_next;
  warp_vec_t warp_live;
  warp_vec_t warp_blocked;
  warp_vec_t slot_busy;
  warp_vec_t event_busy;
  cta_vec_t cta_dead;
  kill_t cta_freed;
  logic [MaxCtas-1:0] lsu_busy;
  err_evt_t err;
  logic [4:0] resident;

  gsc_cta #(
      .Cfg(Cfg)
  ) dut (
      .clk,
      .rst_ni,
      .cta_valid_i      (cta_valid),
      .cta_ready_o      (cta_ready),
      .cta_desc_i       (cta_desc),
      .done_valid_o     (done_valid),
      .done_ready_i     (done_ready),
      .done_o           (done),
      .policy_i         (policy),
      .quiesce_i        (quiesce),
      .abort_i          (abort),
      .abort_done_o     (abort_done),
      .warp_init_o      (warp_init),
      .cta_info_o       (cta_info),
      .rf_clear_o       (rf_clear),
      .rf_clear_done_i  (rf_clear_done),
      .smem_clear_o     (smem_clear),
      .smem_clear_done_i(smem_clear_done),
      .inv_req_o        (inv_req),
      .inv_done_i       (inv_done),
      .bar_arrive_i     (bar_arrive),
      .bar_release_o    (bar_release),
      .exit_i           (exit_evt),
      .fault_i          (fault),
      .kill_req_i       (kill_req),
      .kill_err_i       ('0),
      .kill_o           (kill),
      .kill_next_o      (kill_next),
      .cta_dead_o       (cta_dead),
      .cta_freed_o      (cta_freed),
      .warp_live_i      (warp_live),
      .warp_blocked_i   (warp_blocked),
      .slot_busy_i      (slot_busy),
      .event_busy_i     (event_busy),
      .lsu_busy_i       (lsu_busy),
      .err_o            (err),
      .resident_o       (resident)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL at %0t: %s", $time, what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Model of placement
  // ---------------------------------------------------------------------------

  typedef struct {
    int slice;
    int slot;
    int row;
    gang_e gang;
  } place_t;

  typedef struct {
    cta_desc_t desc;
    bit launch_error;
    bit [4:0] reasons;
    bit placed;
    int slot;
    int warps;
    int rows;
    int smem_base;
    int granules;
    place_t where[$];
    int inits;
    status_e status;
    err_rec_t first;
    bit first_valid;
    int reports;
    bit [7:0] live_mask[$];
    int arrived[$];
    bit [7:0] wait_lanes[$];
    bit [7:0][31:0] wait_pc[$];
    int live;
    int arrivals;
  } cta_t_model;

  bit row_used[MaxSlices][256];
  bit slot_used[MaxSlices][MaxSlots];
  bit granule_used[64];
  cta_t_model ctas[int];
  int accept_order[$];
  int place_queue[$];
  int placing_id = -1;

  function automatic int ceil_div(int a, int b);
    return (a + b - 1) / b;
  endfunction

  function automatic int occupancy(int regs);
    int rows = ceil_div(regs, 4);
    int fit = 256 / rows;
    return (fit < WPS) ? fit : WPS;
  endfunction

  function automatic bit [4:0] launch_reasons(cta_desc_t d);
    bit [4:0] r = '0;
    r[0] = d.threads == 0 || d.threads > 1024;
    r[1] = d.regs == 0 || d.regs > 64;
    r[2] = !(d.gang_size inside {3'd1, 3'd2, 3'd4}) || int'(d.gang_size) > NS;
    r[3] = int'(d.smem_bytes) > int'(Cfg.smem_bytes);
    if (!r[0] && !r[1]) r[4] = ceil_div(int'(d.threads), 8) > NS * occupancy(int'(d.regs));
    return r;
  endfunction

  function automatic int first_run(bit used[MaxSlices][256], int s, int len);
    for (int i = 0; i + len <= 256; i++) begin
      bit ok = 1'b1;
      for (int j = 0; j < len; j++) if (used[s][i+j]) ok = 1'b0;
      if (ok) return i;
    end
    return -1;
  endfunction

  function automatic int first_slot(bit used[MaxSlices][MaxSlots], int s);
    for (int t = 0; t < WPS; t++) if (!used[s][t]) return t;
    return -1;
  endfunction

  function automatic int load_of(bit used[MaxSlices][MaxSlots], int s);
    int n = 0;
    for (int t = 0; t < MaxSlots; t++) n += used[s][t];
    return n;
  endfunction

  // Gangs of four take one slot in slices 0 to 3, gangs of two one slot in the
  // less loaded pair that fits, and lone warps the least loaded slice that
  // fits. Ties go to the lowest slot, row and slice. Returns 0 when the CTA
  // does not fit now.
  function automatic bit model_place(ref cta_t_model m, input bit commit);
    bit rows_now[MaxSlices][256] = row_used;
    bit slots_now[MaxSlices][MaxSlots] = slot_used;
    bit gran_now[64] = granule_used;
    int next = 0;
    int k = m.rows;
    int base = -1;
    m.where.delete();
    if (m.granules == 0) base = 0;
    else begin
      for (int i = 0; i + m.granules <= Granules && base < 0; i++) begin
        bit ok = 1'b1;
        for (int j = 0; j < m.granules; j++) if (gran_now[i+j]) ok = 1'b0;
        if (ok) base = i;
      end
    end
    if (base < 0) return 1'b0;
    for (int j = 0; j < m.granules; j++) gran_now[base+j] = 1'b1;
    m.smem_base = base;

    while (next < m.warps) begin
      int left = m.warps - next;
      int unit = (m.desc.gang_size == 4 && left >= 4) ? 4 :
                 (m.desc.gang_size >= 2 && left >= 2) ? 2 : 1;
      int chosen[$];
      int slot = -1;
      if (unit == 4) begin
        for (int t = 0; t < WPS && slot < 0; t++) begin
          if (!slots_now[0][t] && !slots_now[1][t] && !slots_now[2][t] && !slots_now[3][t])
            slot = t;
        end
        for (int s = 0; s < 4; s++) if (first_run(rows_now, s, k) < 0) slot = -1;
        if (slot < 0) return 1'b0;
        chosen = '{0, 1, 2, 3};
      end else if (unit == 2) begin
        int pslot[2] = '{-1, -1};
        int pload[2] = '{0, 0};
        for (int p = 0; p < NS / 2; p++) begin
          for (int t = 0; t < WPS && pslot[p] < 0; t++) begin
            if (!slots_now[2*p][t] && !slots_now[2*p+1][t]) pslot[p] = t;
          end
          if (first_run(rows_now, 2 * p, k) < 0 || first_run(rows_now, 2 * p + 1, k) < 0)
            pslot[p] = -1;
          pload[p] = load_of(slots_now, 2 * p) + load_of(slots_now, 2 * p + 1);
        end
        if (pslot[1] >= 0 && (pslot[0] < 0 || pload[1] < pload[0])) begin
          chosen = '{2, 3};
          slot   = pslot[1];
        end else if (pslot[0] >= 0) begin
          chosen = '{0, 1};
          slot   = pslot[0];
        end else return 1'b0;
      end else begin
        int best = -1;
        for (int s = 0; s < NS; s++) begin
          if (first_slot(slots_now, s) >= 0 && first_run(rows_now, s, k) >= 0) begin
            if (best < 0 || load_of(slots_now, s) < load_of(slots_now, best)) best = s;
          end
        end
        if (best < 0) return 1'b0;
        chosen = '{best};
        slot   = first_slot(slots_now, best);
      end
      foreach (chosen[i]) begin
        place_t p;
        int s = chosen[i];
        p.slice = s;
        p.slot  = slot;
        p.row   = first_run(rows_now, s, k);
        p.gang  = (unit == 4) ? GangFour : (unit == 2) ? GangTwo : GangOne;
        for (int j = 0; j < k; j++) rows_now[s][p.row+j] = 1'b1;
        slots_now[s][slot] = 1'b1;
        m.where.push_back(p);
      end
      next += unit;
    end
    if (commit) begin
      row_used = rows_now;
      slot_used = slots_now;
      granule_used = gran_now;
    end
    return 1'b1;
  endfunction

  function automatic void model_free(place_t where[$], int rows, int smem_base, int granules);
    foreach (where[i]) begin
      for (int j = 0; j < rows; j++) row_used[where[i].slice][where[i].row+j] = 1'b0;
      slot_used[where[i].slice][where[i].slot] = 1'b0;
    end
    for (int j = 0; j < granules; j++) granule_used[smem_base+j] = 1'b0;
  endfunction

  bit exact_model = 1'b1;

  // Placement as the DUT chose it, checked against the rules and against
  // every resident warp instead of predicted
  function automatic place_t observed_place(cta_t_model m, int k);
    place_t p;
    int full = m.warps / int'(m.desc.gang_size);
    int unit;
    int first;
    p.slice = int'(warp_init.warp[6:5]);
    p.slot  = int'(warp_init.warp[4:0]);
    p.row   = int'(warp_init.row_base);
    if (k < full * int'(m.desc.gang_size)) begin
      unit  = int'(m.desc.gang_size);
      first = k - k % unit;
    end else begin
      int tail = m.warps - full * int'(m.desc.gang_size);
      int rest = k - full * int'(m.desc.gang_size);
      unit  = (tail >= 2 && rest < 2) ? 2 : 1;
      first = (unit == 2) ? full * int'(m.desc.gang_size) : k;
    end
    p.gang = (unit == 4) ? GangFour : (unit == 2) ? GangTwo : GangOne;
    if (unit == 4) check(p.slice == k - first, "gang of four member in the wrong slice");
    if (unit == 2 && k == first) check(p.slice % 2 == 0, "gang of two leader in an odd slice");
    if (k != first) begin
      check(p.slot == m.where[first].slot && p.slice == m.where[k-1].slice + 1,
            "gang member off its leader's slot");
    end
    check(p.slice < NS && p.slot < WPS && p.row + m.rows <= 256, "warp outside the build");
    check(!slot_used[p.slice][p.slot], $sformatf("slot %0d/%0d given twice", p.slice, p.slot));
    slot_used[p.slice][p.slot] = 1'b1;
    for (int j = 0; j < m.rows && p.row + j < 256; j++) begin
      check(!row_used[p.slice][p.row+j], $sformatf(
            "row %0d of slice %0d given twice", p.row + j, p.slice));
      row_used[p.slice][p.row+j] = 1'b1;
    end
    return p;
  endfunction

  function automatic int warp_index(place_t p);
    return p.slice * MaxSlots + p.slot;
  endfunction

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------

  int clear_delay[MaxSlices];
  int clear_pending[MaxSlices];
  int smem_pending_base;
  int smem_pending_count;
  int clears_done[MaxSlices][$];
  int smem_delay;
  int smem_done_base = -1;
  int smem_done_count = 0;
  int inv_delay;
  bit inv_seen;
  bit [7:0] live_mask[MaxWarps];
  int ready_percent = 70;
  int release_count = 0;
  err_evt_t errors[$];

  initial begin
    for (int s = 0; s < MaxSlices; s++) clear_delay[s] = -1;
    smem_delay = -1;
    inv_delay  = -1;
    for (int w = 0; w < MaxWarps; w++) live_mask[w] = '0;
  end

  always @(posedge clk) begin
    rf_clear_done <= '0;
    smem_clear_done <= 1'b0;
    inv_done <= 1'b0;
    for (int s = 0; s < MaxSlices; s++) begin
      if (!rst_ni) begin
        clear_delay[s] <= -1;
        clears_done[s].delete();
      end else if (rf_clear[s].valid) begin
        check(clear_delay[s] < 0, "second register clear prior the first was done");
        check(s < NS, "register clear to a slice outside the build");
        clear_delay[s]   <= 1 + $urandom_range(3);
        clear_pending[s] <= 64 * int'(rf_clear[s].row_base) + int'(rf_clear[s].row_count);
      end else if (clear_delay[s] == 0) begin
        rf_clear_done[s] <= 1'b1;
        clears_done[s].push_back(clear_pending[s]);
        clear_delay[s] <= -1;
      end else if (clear_delay[s] > 0) clear_delay[s] <= clear_delay[s] - 1;
    end
    if (!rst_ni) begin
      smem_delay <= -1;
    end else if (smem_clear.valid) begin
      smem_delay <= 2 + $urandom_range(4);
      smem_pending_base <= int'(smem_clear.granule_base);
      smem_pending_count <= int'(smem_clear.granule_count);
    end else if (smem_delay == 0) begin
      smem_clear_done <= 1'b1;
      smem_done_base <= smem_pending_base;
      smem_done_count <= smem_pending_count;
      smem_delay <= -1;
    end else if (smem_delay > 0) smem_delay <= smem_delay - 1;
    if (!rst_ni) inv_delay <= -1;
    else if (inv_req && inv_delay < 0 && !inv_done) inv_delay <= 3;
    else if (inv_delay == 0) begin
      inv_done  <= 1'b1;
      inv_seen  <= 1'b1;
      inv_delay <= -1;
    end else if (inv_delay > 0) inv_delay <= inv_delay - 1;
  end

  // Divergence model: a warp turns live a few cycles after its init and stays
  // live until all its threads leave
  localparam int LiveDelay = 5;
  int cycle = 0;
  int pending_due[$];
  int pending_warp[$];
  int pending_cta[$];
  bit [7:0] pending_mask[$];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (warp_init.valid) begin
      pending_due.push_back(cycle + LiveDelay);
      pending_warp.push_back(int'(warp_init.warp));
      pending_cta.push_back(int'(warp_init.cta));
      pending_mask.push_back(warp_init.live);
    end
    while (pending_due.size() != 0 && pending_due[0] <= cycle) begin
      live_mask[pending_warp[0]] <= pending_mask[0];
      void'(pending_due.pop_front());
      void'(pending_warp.pop_front());
      void'(pending_cta.pop_front());
      void'(pending_mask.pop_front());
    end
    if (kill.valid) begin
      for (int i = pending_cta.size() - 1; i >= 0; i--) begin
        if (pending_cta[i] == int'(kill.cta)) begin
          pending_due.delete(i);
          pending_warp.delete(i);
          pending_cta.delete(i);
          pending_mask.delete(i);
        end
      end
      foreach (ctas[i]) begin
        if (ctas[i].placed && ctas[i].reports == 0 && ctas[i].slot == int'(kill.cta)) begin
          foreach (ctas[i].where[k]) begin
            live_mask[warp_index(ctas[i].where[k])] <= '0;
            ctas[i].live_mask[k] = '0;
          end
        end
      end
    end
    for (int s = 0; s < MaxSlices; s++) begin
      if (exit_evt[s].valid)
        live_mask[exit_evt[s].warp] <= live_mask[exit_evt[s].warp] & ~exit_evt[s].mask;
    end
  end

  always_comb begin
    for (int w = 0; w < MaxWarps; w++) warp_live[w] = live_mask[w] != '0;
  end

  always @(posedge clk) done_ready <= ($urandom_range(99) < ready_percent);

  // Warp init against the model
  always @(posedge clk) begin
    if (rst_ni && warp_init.valid) begin
      int id;
      if (placing_id < 0) begin
        check(place_queue.size() > 0, "warp init with no CTA waiting for placement");
        if (place_queue.size() > 0) begin
          placing_id = place_queue.pop_front();
          check(cta_info[warp_init.cta].cta_id == placing_id && cta_info[warp_init.cta].valid,
                $sformatf("CTA slot %0d does not hold CTA %0d", warp_init.cta, placing_id));
          if (exact_model) begin
            automatic cta_t_model m = ctas[placing_id];
            check(model_place(m, 1'b1), $sformatf(
                  "CTA %0d placed although it does not fit", placing_id));
            ctas[placing_id] = m;
          end else begin
            ctas[placing_id].smem_base = int'(cta_info[warp_init.cta].smem_base);
            for (int j = 0; j < ctas[placing_id].granules; j++) begin
              check(!granule_used[ctas[placing_id].smem_base+j], "shared granule given twice");
              granule_used[ctas[placing_id].smem_base+j] = 1'b1;
            end
          end
          ctas[placing_id].placed = 1'b1;
          ctas[placing_id].slot   = int'(warp_init.cta);
          check(int'(cta_info[warp_init.cta].smem_base) == ctas[placing_id].smem_base, $sformatf(
                "CTA %0d shared base %0d, model %0d",
                placing_id,
                cta_info[warp_init.cta].smem_base,
                ctas[placing_id].smem_base
                ));
          if (ctas[placing_id].granules != 0) begin
            check(
                smem_done_base == ctas[placing_id].smem_base &&
                  smem_done_count == ctas[placing_id].granules,
                $sformatf(
                "CTA %0d shared clear %0d+%0d", placing_id, smem_done_base, smem_done_count));
          end
          smem_done_base = -1;
          if (ctas[placing_id].desc.invalidate) check(inv_seen, "no invalidate prior warp init");
          inv_seen = 1'b0;
        end
      end
      if (placing_id >= 0) begin
        automatic int k = ctas[placing_id].inits;
        automatic place_t p;
        automatic int found = -1;
        automatic bit [7:0] live = '1;
        id = placing_id;
        if (!exact_model) begin
          p = observed_place(ctas[id], k);
          ctas[id].where.push_back(p);
        end
        p = ctas[id].where[k];
        if (k == ctas[id].warps - 1 && ctas[id].desc.threads % 8 != 0)
          live = 8'((1 << (ctas[id].desc.threads % 8)) - 1);
        check(warp_init.warp == warp_t'(warp_index(p
              )) && warp_init.row_base == row_t'(p.row) && warp_init.gang == p.gang, $sformatf(
              "CTA %0d warp %0d at %0d/%0d row %0d gang %0d, model %0d/%0d row %0d gang %0d",
              id,
              k,
              warp_init.warp[6:5],
              warp_init.warp[4:0],
              warp_init.row_base,
              warp_init.gang,
              p.slice,
              p.slot,
              p.row,
              p.gang
              ));
        check(
            warp_init.live == live && warp_init.tid_base == tid_t'(8 * k) &&
              warp_init.row_count == 5'(ctas[id].rows) && warp_init.pc == ctas[id].desc.entry_pc,
            $sformatf("CTA %0d warp %0d fields", id, k));
        for (int i = 0; i < clears_done[p.slice].size(); i++) begin
          if (clears_done[p.slice][i] == 64 * p.row + ctas[id].rows) found = i;
        end
        check(found >= 0, $sformatf("CTA %0d warp %0d rows not cleared prior init", id, k));
        if (found >= 0) clears_done[p.slice].delete(found);
        ctas[id].live_mask.push_back(live);
        ctas[id].arrived.push_back(0);
        ctas[id].wait_lanes.push_back('0);
        ctas[id].wait_pc.push_back('0);
        ctas[id].inits++;
        if (ctas[id].inits == ctas[id].warps) begin
          for (int s = 0; s < MaxSlices; s++) begin
            check(clears_done[s].size() == 0, "register clear left over after placement");
            clears_done[s].delete();
          end
          placing_id = -1;
        end
      end
    end
  end

  // Completion reports
  always @(posedge clk) begin
    if (rst_ni && done_valid && done_ready) begin
      automatic int id = int'(done.cta_id);
      check(ctas.exists(id), $sformatf("report for unknown CTA %0d", id));
      if (ctas.exists(id)) begin
        ctas[id].reports++;
        check(ctas[id].reports == 1, $sformatf("CTA %0d reported twice", id));
        check(done.status == ctas[id].status, $sformatf(
              "CTA %0d status %0d, model %0d", id, done.status, ctas[id].status));
        if (ctas[id].first_valid) begin
          check(
              done.first_error.cls == ctas[id].first.cls &&
                done.first_error.pc == ctas[id].first.pc &&
                done.first_error.addr == ctas[id].first.addr &&
                done.first_error.warp == ctas[id].first.warp &&
                done.first_error.lane == ctas[id].first.lane,
              $sformatf(
              "CTA %0d first error class %0d pc %h warp %h lane %0d, model %0d pc %h warp %h lane %0d",
              id,
              done.first_error.cls,
              done.first_error.pc,
              done.first_error.warp,
              done.first_error.lane,
              ctas[id].first.cls,
              ctas[id].first.pc,
              ctas[id].first.warp,
              ctas[id].first.lane
              ));
        end else begin
          check(done.first_error.cls == ErrNone, $sformatf("CTA %0d has a first error", id));
        end
        if (ctas[id].launch_error) begin
          check(
              done.first_error.syndrome[4:0] == ctas[id].reasons, $sformatf(
              "CTA %0d launch reasons %b, model %b", id, done.first_error.syndrome, ctas[id].reasons
              ));
        end
        if (ctas[id].placed && ctas[id].status != StatusAborted)
          model_free(ctas[id].where, ctas[id].rows, ctas[id].smem_base, ctas[id].granules);
      end
    end
    if (rst_ni && err.valid) errors.push_back(err);
    if (rst_ni && bar_release.valid) begin
      automatic int id = int'(cta_info[bar_release.cta].cta_id);
      release_count++;
      check(ctas.exists(id) && ctas[id].arrivals == ctas[id].live && ctas[id].arrivals > 0,
            $sformatf("barrier of CTA %0d released early", id));
      if (ctas.exists(id)) begin
        ctas[id].arrivals = 0;
        foreach (ctas[id].arrived[i]) ctas[id].arrived[i] = 0;
        foreach (ctas[id].wait_lanes[i]) ctas[id].wait_lanes[i] = '0;
      end
    end
  end

  // A slot is freed only after the report of the CTA placed in it was offered
  bit offered[int];
  int frees = 0;

  always @(posedge clk) begin
    if (rst_ni && done_valid) offered[int'(done.cta_id)] = 1'b1;
    if (rst_ni && cta_freed.valid) begin
      frees++;
      foreach (ctas[i]) begin
        if (ctas[i].placed && ctas[i].slot == int'(cta_freed.cta) && !offered.exists(i)) begin
          check(0, $sformatf("slot %0d freed before the report of CTA %0d", cta_freed.cta, i));
        end
      end
    end
  end

  // Dead bits: set by a kill, kept until the slot is placed again
  int dead_owner[MaxCtas];

  initial foreach (dead_owner[c]) dead_owner[c] = -1;

  always @(posedge clk) begin
    if (!rst_ni) begin
      foreach (dead_owner[c]) dead_owner[c] = -1;
    end else begin
      if (kill.valid) begin
        check(cta_info[kill.cta].valid, "kill of a slot without a CTA");
        dead_owner[kill.cta] = int'(cta_info[kill.cta].cta_id);
      end
      for (int c = 0; c < MaxCtas; c++) begin
        if (cta_dead[c]) check(dead_owner[c] >= 0, $sformatf("slot %0d dead without a kill", c));
        if (dead_owner[c] >= 0 && ctas[dead_owner[c]].reports == 0) begin
          check(cta_dead[c], $sformatf("slot %0d of killed CTA %0d not dead", c, dead_owner[c]));
        end
      end
      if (warp_init.valid) begin
        check(!cta_dead[warp_init.cta], "warp init into a dead slot");
        dead_owner[warp_init.cta] = -1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  int next_id = 100;

  task automatic idle_inputs();
    cta_valid = 1'b0;
    cta_desc = '0;
    policy = '{merge_en: 1'b1, loadsplit_en: 1'b1, precise: 1'b1};
    quiesce = 1'b0;
    abort = 1'b0;
    bar_arrive = '0;
    exit_evt = '0;
    fault = '0;
    kill_req = '0;
    warp_blocked = '0;
    slot_busy = '0;
    event_busy = '0;
    lsu_busy = '0;
  endtask

  task automatic cycles(int n);
    repeat (n) @(posedge clk);
    #1;
  endtask

  function automatic cta_desc_t make_desc(int threads, int regs, int gang, int smem,
                                          bit invalidate = 1'b0);
    cta_desc_t d;
    d.invalidate = invalidate;
    d.param_addr = 32'h8000_0000 + 32'(next_id);
    d.gang_size = 3'(gang);
    d.smem_bytes = 17'(smem);
    d.regs = 7'(regs);
    d.threads = 11'(threads);
    d.cta_id = 32'(next_id);
    d.entry_pc = 32'h1000 + 32'(next_id * 16);
    return d;
  endfunction

  // Sends one descriptor and returns its id
  task automatic launch(input cta_desc_t d, output int id);
    cta_t_model m;
    id = int'(d.cta_id);
    next_id++;
    m.desc = d;
    m.reasons = launch_reasons(d);
    m.launch_error = m.reasons != '0;
    m.placed = 1'b0;
    m.warps = ceil_div(int'(d.threads), 8);
    m.rows = ceil_div(int'(d.regs), 4);
    m.granules = ceil_div(int'(d.smem_bytes), SmemGranule);
    m.inits = 0;
    m.status = m.launch_error ? StatusLaunchError : StatusOk;
    m.first_valid = m.launch_error;
    m.first = '0;
    m.first.cls = ErrLaunch;
    m.first.pc = d.entry_pc;
    m.first.addr = d.cta_id;
    m.reports = 0;
    m.live = int'(d.threads);
    m.arrivals = 0;
    ctas[id] = m;
    accept_order.push_back(id);
    if (!m.launch_error) place_queue.push_back(id);
    cta_desc  = d;
    cta_valid = 1'b1;
    begin
      int n = 0;
      do begin
        @(posedge clk);
        n++;
      end while (!cta_ready && n < 5000);
      check(cta_ready, $sformatf("CTA %0d not accepted", id));
    end
    #1;
    cta_valid = 1'b0;
  endtask

  task automatic wait_placed(int id, int limit = 3000);
    int n = 0;
    while (ctas[id].inits < ctas[id].warps && n < limit) begin
      cycles(1);
      n++;
    end
    check(ctas[id].inits == ctas[id].warps, $sformatf("CTA %0d not placed in time", id));
    cycles(LiveDelay + 4);
  endtask

  task automatic wait_report(int id, int limit = 2000);
    int n = 0;
    while (ctas[id].reports == 0 && n < limit) begin
      cycles(1);
      n++;
    end
    check(ctas[id].reports == 1, $sformatf("CTA %0d not reported in time", id));
    cycles(60);
  endtask

  // One exit or halt event on warp k of a CTA
  task automatic exit_threads(int id, int k, bit [7:0] mask, bit halt = 1'b0);
    place_t p = ctas[id].where[k];
    bit [7:0] gone = mask & ctas[id].live_mask[k];
    exit_evt = '0;
    exit_evt[p.slice] = '{
        valid: 1'b1,
        warp: warp_t'(warp_index(p)),
        cta: cta_t'(ctas[id].slot),
        mask: gone,
        halt: halt
    };
    ctas[id].live -= $countones(gone);
    ctas[id].live_mask[k] &= ~gone;
    if (halt) begin
      ctas[id].arrivals -= ctas[id].arrived[k];
      ctas[id].arrived[k] = 0;
      ctas[id].wait_lanes[k] = '0;
    end
    cycles(1);
    exit_evt = '0;
  endtask

  // Arrival of one issuing group (a lone warp or the members of a gang)
  task automatic arrive(int id, int k, int members, bit [7:0] mask, bit [31:0] pc = 32'h40);
    bar_arrive = '0;
    bar_arrive.valid = 1'b1;
    bar_arrive.cta = cta_t'(ctas[id].slot);
    bar_arrive.slot = slot_t'(ctas[id].where[k].slot);
    bar_arrive.pc = pc;
    for (int m = 0; m < members; m++) begin
      place_t p = ctas[id].where[k+m];
      bit [7:0] lanes = mask & ctas[id].live_mask[k+m];
      bar_arrive.group[p.slice] = 1'b1;
      bar_arrive.mask[8*p.slice+:8] = lanes;
      ctas[id].arrivals += $countones(lanes);
      ctas[id].arrived[k+m] += $countones(lanes);
      ctas[id].wait_lanes[k+m] |= lanes;
      for (int l = 0; l < 8; l++) if (lanes[l]) ctas[id].wait_pc[k+m][l] = pc;
    end
    cycles(1);
    bar_arrive = '0;
  endtask

  task automatic expect_release(int id, bit expected, string what);
    int prior = release_count;
    cycles(4);
    check((release_count != prior) == expected, $sformatf(
          "%s: release %0d, expected %0d", what, release_count != prior, expected));
  endtask

  // An arrival that leaves the LSU after its warp has halted does not count
  task automatic test_arrival_after_halt();
    int a;
    place_t p;
    launch(make_desc(24, 8, 1, 0), a);
    wait_placed(a);
    exit_threads(a, 1, '1, 1'b1);
    arrive(a, 0, 1, '1);
    expect_release(a, 0, "8 of 16 after the halt");
    p = ctas[a].where[1];
    bar_arrive = '0;
    bar_arrive.valid = 1'b1;
    bar_arrive.cta = cta_t'(ctas[a].slot);
    bar_arrive.slot = slot_t'(p.slot);
    bar_arrive.group[p.slice] = 1'b1;
    bar_arrive.mask[8*p.slice+:8] = '1;
    bar_arrive.pc = 32'h40;
    cycles(1);
    bar_arrive = '0;
    expect_release(a, 0, "late arrival of the halted warp ignored");
    arrive(a, 2, 1, '1);
    expect_release(a, 1, "16 of 16 once the last live warp arrives");
    finish_cta(a);
    wait_report(a);
  endtask

  // BARRIER record: the lowest waiting warp of the CTA, its lowest waiting
  // lane and the PC of the barrier that lane waits at
  function automatic err_rec_t stuck_record(int id);
    err_rec_t rec = '0;
    rec.cls = ErrBarrier;
    rec.cta = cta_t'(ctas[id].slot);
    for (int k = ctas[id].warps - 1; k >= 0; k--) begin
      if (ctas[id].wait_lanes[k] != '0) begin
        int lane = 0;
        while (!ctas[id].wait_lanes[k][lane]) lane++;
        rec.warp = warp_t'(warp_index(ctas[id].where[k]));
        rec.lane = 5'(lane);
        rec.pc   = ctas[id].wait_pc[k][lane];
      end
    end
    return rec;
  endfunction

  task automatic finish_cta(int id);
    for (int k = 0; k < ctas[id].warps; k++) begin
      if (ctas[id].live_mask[k] != '0) exit_threads(id, k, '1);
    end
  endtask

  task automatic expect_no_init(int cycles_to_watch, string what);
    int prior = 0;
    foreach (ctas[i]) prior += ctas[i].inits;
    cycles(cycles_to_watch);
    begin
      int after = 0;
      foreach (ctas[i]) after += ctas[i].inits;
      check(after == prior, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_basic();
    int a;
    launch(make_desc(64, 8, 1, 2048, 1'b1), a);
    wait_placed(a);
    check(resident == 5'd1, "one resident CTA");
    finish_cta(a);
    wait_report(a);
    check(resident == 5'd0, "no resident CTA after the report");
  endtask

  task automatic test_occupancy(int regs);
    int big;
    int light;
    int over;
    int cap = NS * occupancy(regs);
    launch(make_desc(cap * 8 + 1, regs, 1, 0), over);
    wait_report(over);
    launch(make_desc(cap * 8, regs, 1, 0), big);
    wait_placed(big);
    for (int s = 0; s < NS; s++) begin
      int n = 0;
      foreach (ctas[big].where[i]) n += (ctas[big].where[i].slice == s);
      check(n == occupancy(regs), $sformatf("%0d registers: slice %0d holds %0d warps", regs, s, n
            ));
    end
    launch(make_desc(8, regs, 1, 0), light);
    expect_no_init(200, $sformatf("%0d registers: a CTA was placed in a full core", regs));
    finish_cta(big);
    wait_report(big);
    wait_placed(light);
    finish_cta(light);
    wait_report(light);
  endtask

  task automatic test_gangs();
    int a;
    int b;
    int c;
    int d;
    int e;
    if (NS == 4) begin
      launch(make_desc(100, 12, 4, 0), a);
      wait_placed(a);
      launch(make_desc(56, 20, 4, 1024), c);
      wait_placed(c);

      // Three warps in gangs of four: a gang of two and a lone warp
      launch(make_desc(20, 12, 4, 0), e);
      wait_placed(e);
    end
    launch(make_desc(40, 16, 2, 3000), b);
    wait_placed(b);
    launch(make_desc(20, 5, 2, 0), d);
    wait_placed(d);
    if (NS == 4) begin
      finish_cta(a);
      finish_cta(c);
      finish_cta(e);
    end
    finish_cta(b);
    finish_cta(d);
    if (NS == 4) begin
      wait_report(a);
      wait_report(c);
      wait_report(e);
    end
    wait_report(b);
    wait_report(d);
  endtask

  // Holes of 15 rows cannot take a warp of 16 rows
  task automatic test_fragmentation();
    int light[7];
    int heavy[7];
    int fill;
    int late;
    for (int i = 0; i < 7; i++) begin
      launch(make_desc(8 * NS, 4, 1, 1024), light[i]);
      wait_placed(light[i]);
      launch(make_desc(8 * NS, 60, 1, 0), heavy[i]);
      wait_placed(heavy[i]);
    end
    launch(make_desc(8 * NS * 9, 64, 1, 0), fill);
    wait_placed(fill);
    for (int i = 0; i < 7; i++) finish_cta(heavy[i]);
    for (int i = 0; i < 7; i++) wait_report(heavy[i]);
    launch(make_desc(8 * NS, 64, 1, 0), late);
    expect_no_init(200, "a 16-row warp was placed in 15-row holes");
    finish_cta(light[0]);
    wait_report(light[0]);
    wait_placed(late);
    foreach (ctas[late].where[i]) check(ctas[late].where[i].row == 0, "late CTA not at row 0");
    finish_cta(late);
    finish_cta(fill);
    for (int i = 1; i < 7; i++) finish_cta(light[i]);
    wait_report(late);
    wait_report(fill);
    for (int i = 1; i < 7; i++) wait_report(light[i]);
  endtask

  task automatic test_oversized();
    int id;
    int ok;
    cta_desc_t bad[$];
    bad.push_back(make_desc(0, 8, 1, 0));
    bad.push_back(make_desc(1025, 8, 1, 0));
    bad.push_back(make_desc(64, 0, 1, 0));
    bad.push_back(make_desc(64, 65, 1, 0));
    bad.push_back(make_desc(64, 8, 3, 0));
    bad.push_back(make_desc(64, 8, 0, 0));
    bad.push_back(make_desc(64, 8, 7, 0));
    if (NS < 4) bad.push_back(make_desc(64, 8, 4, 0));
    bad.push_back(make_desc(64, 8, 1, 65537));
    bad.push_back(make_desc(1024, 64, 1, 0));
    foreach (bad[i]) begin
      cta_desc_t d = bad[i];
      d.cta_id = 32'(next_id);
      launch(d, id);
    end
    launch(make_desc(16, 8, 1, 0), ok);
    wait_placed(ok, 400);
    finish_cta(ok);
    wait_report(ok);
    foreach (accept_order[i]) begin
      int a = accept_order[i];
      if (ctas[a].launch_error)
        check(ctas[a].reports == 1, $sformatf("no launch error for %0d", a));
    end
    begin
      int launch_records = 0;
      int expected = 0;
      foreach (errors[i]) if (errors[i].rec.cls == ErrLaunch && errors[i].irq) launch_records++;
      foreach (ctas[i]) expected += ctas[i].launch_error;
      check(launch_records == expected, $sformatf(
            "%0d launch records, model %0d", launch_records, expected));
    end
  endtask

  task automatic test_barrier();
    int a;
    int g;
    launch(make_desc(20, 8, 1, 0), a);
    wait_placed(a);
    arrive(a, 0, 1, '1);
    expect_release(a, 0, "8 of 20");
    arrive(a, 1, 1, '1);
    expect_release(a, 0, "16 of 20");
    exit_threads(a, 0, '1, 1'b1);
    expect_release(a, 0, "halt takes its 8 arrivals back");
    arrive(a, 2, 1, '1);
    expect_release(a, 1, "12 of 12 after the halt");
    arrive(a, 1, 1, 8'h0f);
    expect_release(a, 0, "4 of 12");
    exit_threads(a, 1, 8'hf0);
    expect_release(a, 0, "4 of 8");
    exit_threads(a, 2, 8'h0f);
    expect_release(a, 1, "exit completes the barrier");
    finish_cta(a);
    wait_report(a);

    if (NS >= 2) begin
      launch(make_desc(32, 8, 2, 0), g);
      wait_placed(g);
      arrive(g, 0, 2, '1);
      expect_release(g, 0, "gang of two, 16 of 32");
      arrive(g, 2, 2, 8'h7f);
      expect_release(g, 0, "30 of 32");
      exit_threads(g, 2, 8'h80);
      exit_threads(g, 3, 8'h80);
      expect_release(g, 1, "30 of 30 after exits");
      finish_cta(g);
      wait_report(g);
    end
  endtask

  task automatic block_all(int id, bit value);
    for (int k = 0; k < ctas[id].warps; k++) warp_blocked[warp_index(ctas[id].where[k])] = value;
  endtask

  task automatic expect_stuck(int id);
    int records = 0;
    errors.delete();
    ctas[id].status = StatusKilled;
    ctas[id].first_valid = 1'b1;
    ctas[id].first = stuck_record(id);
    block_all(id, 1'b1);
    wait_report(id, 400);
    block_all(id, 1'b0);
    foreach (errors[i]) begin
      if (errors[i].rec.cls == ErrBarrier && errors[i].irq) begin
        records++;
        check(errors[i].rec == ctas[id].first, $sformatf("CTA %0d barrier record fields", id));
      end
    end
    check(records == 1, $sformatf("%0d barrier records", records));
  endtask

  task automatic test_deadlock();
    int a;
    int b;
    int g;

    // Arrivals out of index order, and two splits of one warp at two barriers
    launch(make_desc(24, 8, 1, 0), a);
    wait_placed(a);
    arrive(a, 0, 1, '1);
    expect_stuck(a);

    launch(make_desc(40, 8, 1, 0), a);
    wait_placed(a);
    arrive(a, 3, 1, 8'hf0, 32'h200);
    arrive(a, 1, 1, 8'h0c, 32'h180);
    arrive(a, 1, 1, 8'h02, 32'h1c0);
    arrive(a, 4, 1, 8'h01, 32'h200);
    expect_stuck(a);

    // The lowest waiting warp halts and a later arrival names the record
    launch(make_desc(24, 8, 1, 0), b);
    wait_placed(b);
    arrive(b, 0, 1, 8'h80, 32'h300);
    exit_threads(b, 0, '1, 1'b1);
    arrive(b, 2, 1, 8'h3c, 32'h340);
    expect_stuck(b);

    // Gang arrivals name the lowest member with a waiting lane
    if (NS >= 2) begin
      launch(make_desc(32, 8, 2, 0), g);
      wait_placed(g);
      arrive(g, 2, 2, 8'h30, 32'h500);
      arrive(g, 0, 2, 8'h40, 32'h480);
      expect_stuck(g);
    end
  endtask

  task automatic test_drain();
    int a;
    int b;
    int h;
    int w;
    int v;
    launch(make_desc(16, 8, 1, 0), a);
    wait_placed(a);
    w = warp_index(ctas[a].where[0]);
    v = warp_index(ctas[a].where[1]);
    slot_busy[w] = 1'b1;
    event_busy[v] = 1'b1;
    lsu_busy[ctas[a].slot] = 1'b1;
    finish_cta(a);
    cycles(30);
    check(ctas[a].reports == 0, "report while a slice holds a warp");
    slot_busy[w] = 1'b0;
    cycles(30);
    check(ctas[a].reports == 0, "report while a table event is queued");
    event_busy[v] = 1'b0;
    cycles(30);
    check(ctas[a].reports == 0, "report while memory traffic is in flight");

    // Presence low in one sample only does not drain
    slot_busy[v] = 1'b1;
    lsu_busy[ctas[a].slot] = 1'b0;
    cycles(10);
    slot_busy[v] = 1'b0;
    cycles(1);
    slot_busy[v] = 1'b1;
    cycles(20);
    check(ctas[a].reports == 0, "report after a single sample without presence");
    slot_busy[v] = 1'b0;
    wait_report(a, 20);

    // A halted warp drains by presence like any other
    launch(make_desc(16, 8, 1, 0), h);
    wait_placed(h);
    w = warp_index(ctas[h].where[1]);
    slot_busy[w] = 1'b1;
    exit_threads(h, 1, '1, 1'b1);
    exit_threads(h, 0, '1);
    cycles(40);
    check(ctas[h].reports == 0, "halted warp freed while a slice holds it");
    slot_busy[w] = 1'b0;
    wait_report(h, 20);

    // A killed CTA waits for presence, with no fixed settle time
    launch(make_desc(24, 8, 1, 0), b);
    wait_placed(b);
    w = warp_index(ctas[b].where[2]);
    slot_busy[w] = 1'b1;
    kill_req[ctas[b].slot] = 1'b1;
    cycles(1);
    kill_req = '0;
    ctas[b].status = StatusKilled;
    cycles(60);
    check(ctas[b].reports == 0, "killed CTA reported while a slice holds a warp");
    check(cta_dead[ctas[b].slot], "killed CTA slot not dead");
    slot_busy[w] = 1'b0;
    wait_report(b, 20);
    check(cta_dead[ctas[b].slot], "dead bit cleared before the slot is placed again");
  endtask

  task automatic test_fault_and_kill();
    int a;
    int b;
    err_rec_t rec;
    launch(make_desc(32, 8, 1, 0), a);
    wait_placed(a);
    launch(make_desc(32, 8, 1, 0), b);
    wait_placed(b);

    rec = '0;
    rec.cls = ErrAxiRead;
    rec.pc = 32'h1234;
    rec.addr = 32'hdead_0000;
    fault[1] = '{
        valid: 1'b1,
        slot: slot_t'(ctas[a].where[1].slot),
        group: '0,
        cta: cta_t'(ctas[a].slot),
        rec: rec
    };
    cycles(1);
    fault[1] = '0;
    ctas[a].status = StatusFault;
    ctas[a].first_valid = 1'b1;
    ctas[a].first = rec;
    rec.cls = ErrMisaligned;
    rec.pc = 32'h5678;
    fault[0] = '{valid: 1'b1, slot: '0, group: '0, cta: cta_t'(ctas[a].slot), rec: rec};
    cycles(1);
    fault[0] = '0;
    exit_threads(a, 1, '1, 1'b1);
    finish_cta(a);
    wait_report(a);

    kill_req[ctas[b].slot] = 1'b1;
    cycles(1);
    kill_req = '0;
    ctas[b].status = StatusKilled;
    wait_report(b, 200);
  endtask

  // A kill after the CTA drained turns its report into KILLED while the report
  // waits, and is ignored once the report was offered. Late exits and arrivals
  // of a killed CTA do not count.
  task automatic test_late_kill();
    int x;
    int y;
    int z;
    int n;
    launch(make_desc(16, 8, 1, 0), x);
    wait_placed(x);
    launch(make_desc(16, 8, 1, 0), y);
    wait_placed(y);
    launch(make_desc(24, 8, 1, 0), z);
    wait_placed(z);

    ready_percent = 0;
    cycles(2);
    finish_cta(x);
    n = 0;
    while (!done_valid && n < 100) begin
      cycles(1);
      n++;
    end
    check(done_valid && done.cta_id == 32'(x), "report of the first CTA offered");
    finish_cta(y);
    cycles(20);
    kill_req[ctas[y].slot] = 1'b1;
    kill_req[ctas[x].slot] = 1'b1;
    cycles(1);
    kill_req = '0;
    ctas[y].status = StatusKilled;
    cycles(20);
    check(cta_dead[ctas[y].slot], "a kill of a drained CTA sets its dead bit");
    check(!cta_dead[ctas[x].slot], "a kill after the report was offered reached a freed slot");
    ready_percent = 70;
    wait_report(x, 200);
    wait_report(y, 200);

    // Exits and an arrival after the kill, more threads than the CTA has
    kill_req[ctas[z].slot] = 1'b1;
    cycles(1);
    kill_req = '0;
    ctas[z].status = StatusKilled;
    cycles(3);
    for (int r = 0; r < 2; r++) begin
      for (int k = 0; k < 3; k++) begin
        exit_evt = '0;
        exit_evt[ctas[z].where[k].slice] = '{
            valid: 1'b1,
            warp: warp_t'(warp_index(ctas[z].where[k])),
            cta: cta_t'(ctas[z].slot),
            mask: '1,
            halt: r[0]
        };
        cycles(1);
      end
    end
    exit_evt = '0;
    bar_arrive = '0;
    bar_arrive.valid = 1'b1;
    bar_arrive.cta = cta_t'(ctas[z].slot);
    bar_arrive.slot = slot_t'(ctas[z].where[0].slot);
    bar_arrive.group[ctas[z].where[0].slice] = 1'b1;
    bar_arrive.mask = '1;
    cycles(1);
    bar_arrive = '0;
    wait_report(z, 200);
  endtask

  // A kill while the rows are being cleared skips every warp init
  task automatic test_kill_in_prep();
    int a;
    int slot = -1;
    int n = 0;
    launch(make_desc(8 * NS * 8, 8, 1, 0, 1'b1), a);
    while (slot < 0 && n < 200) begin
      for (int c = 0; c < MaxCtas; c++) begin
        if (cta_info[c].valid && int'(cta_info[c].cta_id) == a) slot = c;
      end
      cycles(1);
      n++;
    end
    check(slot >= 0 && ctas[a].inits == 0, "CTA not caught in prep");
    if (slot >= 0 && ctas[a].inits == 0) begin
      void'(place_queue.pop_front());
      ctas[a].placed = 1'b1;
      ctas[a].slot   = slot;
      kill_req[slot] = 1'b1;
      cycles(1);
      kill_req = '0;
      ctas[a].status = StatusKilled;
      wait_report(a, 1000);
      check(ctas[a].inits == 0, "warp init after a kill in prep");
      for (int s = 0; s < MaxSlices; s++) clears_done[s].delete();
    end
  endtask

  task automatic test_abort();
    int r1;
    int r2;
    int waiting;
    int staged;
    int bad;
    int n;
    launch(make_desc(8 * NS, 8, 1, 0), r1);
    wait_placed(r1);
    launch(make_desc(8 * NS * occupancy(64) - 8 * NS, 64, 1, 0), r2);
    wait_placed(r2);
    launch(make_desc(8 * NS * 2, 64, 1, 0), waiting);
    expect_no_init(50, "CTA placed in a full core prior abort");
    launch(make_desc(0, 8, 1, 0), bad);
    launch(make_desc(8, 8, 1, 0), staged);
    ctas[r1].status = StatusAborted;
    ctas[r2].status = StatusAborted;
    ctas[waiting].status = StatusAborted;
    ctas[staged].status = StatusAborted;
    place_queue.delete();
    quiesce = 1'b1;
    cycles(5);
    abort = 1'b1;
    n = 0;
    while (!abort_done && n < 500) begin
      cycles(1);
      n++;
    end
    check(abort_done, "abort not done");
    foreach (ctas[i]) begin
      check(ctas[i].reports == 1, $sformatf(
            "CTA %0d has %0d reports after abort", i, ctas[i].reports));
    end
    check(!cta_ready, "launch port open during abort");
    rst_ni = 1'b0;
    cycles(3);
    abort   = 1'b0;
    quiesce = 1'b0;
    for (int w = 0; w < MaxWarps; w++) live_mask[w] = '0;
    foreach (row_used[s, r]) row_used[s][r] = 1'b0;
    foreach (slot_used[s, t]) slot_used[s][t] = 1'b0;
    foreach (granule_used[g]) granule_used[g] = 1'b0;
    check(!cta_ready, "launch port open in reset");
    rst_ni = 1'b1;
    cycles(2);
    check(cta_ready, "launch port closed after reset");
  endtask

  // A local reset from acceptance until the CTA runs. Quiesce rises offset
  // cycles after the acceptance and the abort three cycles later, as RAS gives
  // them at the earliest. The CTA must get exactly one ABORTED report whether
  // it is being placed, in prep or running. test_abort covers a staged one.
  task automatic test_abort_in_placement();
    int staged = 0;
    int placing = 0;
    int in_prep = 0;
    int running = 0;
    for (int offset = 0; offset <= 120; offset += 3) begin
      int id;
      int n;
      int reports;
      launch(make_desc(64, 8, 1, 1024), id);
      ctas[id].status = StatusAborted;
      cycles(offset);
      quiesce = 1'b1;
      cycles(3);
      abort = 1'b1;
      if (dut.stage_valid) staged++;
      else if (!dut.engine_idle && ctas[id].inits == 0) placing++;
      else if (ctas[id].inits > 0 && ctas[id].inits < ctas[id].warps) in_prep++;
      else if (ctas[id].inits == ctas[id].warps) running++;
      n = 0;
      while (!abort_done && n < 500) begin
        cycles(1);
        n++;
      end
      reports = ctas[id].reports;
      check(abort_done && reports == 1, $sformatf(
            "abort at +%0d: done %0d, %0d reports", offset, abort_done, reports));
      rst_ni = 1'b0;
      cycles(LiveDelay + 3);
      abort   = 1'b0;
      quiesce = 1'b0;
      place_queue.delete();
      placing_id = -1;
      inv_seen   = 1'b0;
      for (int w = 0; w < MaxWarps; w++) live_mask[w] = '0;
      foreach (row_used[s, r]) row_used[s][r] = 1'b0;
      foreach (slot_used[s, t]) slot_used[s][t] = 1'b0;
      foreach (granule_used[g]) granule_used[g] = 1'b0;
      rst_ni = 1'b1;
      cycles(3);
    end
    $display("abort in placement: %0d staged, %0d being placed, %0d in prep, %0d running", staged,
             placing, in_prep, running);
    check(placing > 0 && in_prep > 0 && running > 0, "abort in placement: every phase reached");
  endtask

  // Random CTAs that finish at random times while others are placed
  task automatic test_stress(int count);
    int ids[$];
    int launched = 0;
    exact_model = 1'b0;
    fork
      begin
        for (int i = 0; i < count; i++) begin
          int id;
          int regs = 1 + $urandom_range(63);
          int gang = (NS == 4) ? (1 << $urandom_range(2)) : (1 << $urandom_range(1));
          int most = NS * occupancy(regs) * 8;
          int threads = 1 + $urandom_range(((most < 256) ? most : 256) - 1);
          int smem = ($urandom_range(3) == 0) ? 0 : $urandom_range(8192);
          launch(make_desc(threads, regs, gang, smem, $urandom_range(7) == 0), id);
          ids.push_back(id);
          launched++;
          cycles($urandom_range(20));
        end
      end
      begin
        int finished  [int];
        int guard = 0;
        while ((launched < count || finished.size() < ids.size()) && guard < 200000) begin
          int pick = -1;
          foreach (ids[i]) begin
            if (!finished.exists(
                    ids[i]
                ) && ctas[ids[i]].inits == ctas[ids[i]].warps && (pick < 0 || $urandom_range(
                    2
                ) == 0))
              pick = ids[i];
          end
          if (pick < 0) cycles(1);
          else begin
            cycles(LiveDelay + 3 + $urandom_range(40));
            finished[pick] = 1;
            finish_cta(pick);
          end
          guard++;
        end
      end
    join
    foreach (ids[i]) wait_report(ids[i], 3000);
    exact_model = 1'b1;
  endtask

  initial begin
    idle_inputs();
    cycles(5);
    rst_ni = 1'b1;
    cycles(3);
    check(cta_ready, "launch port open after reset");

    $display("test %0t: basic()", $time);
    test_basic();
    $display("test %0t: occupancy(33)", $time);
    test_occupancy(33);
    $display("test %0t: occupancy(40)", $time);
    test_occupancy(40);
    $display("test %0t: occupancy(64)", $time);
    test_occupancy(64);
    $display("test %0t: gangs()", $time);
    test_gangs();
    if (NS == 4) test_fragmentation();
    $display("test %0t: oversized()", $time);
    test_oversized();
    $display("test %0t: barrier()", $time);
    test_barrier();
    test_arrival_after_halt();
    $display("test %0t: deadlock()", $time);
    test_deadlock();
    $display("test %0t: drain()", $time);
    test_drain();
    $display("test %0t: fault_and_kill()", $time);
    test_fault_and_kill();
    $display("test %0t: late_kill()", $time);
    test_late_kill();
    $display("test %0t: abort()", $time);
    test_kill_in_prep();
    test_stress(60);
    test_abort();
    test_abort_in_placement();

    foreach (ctas[i])
    check(ctas[i].reports == 1, $sformatf("CTA %0d has %0d reports", i, ctas[i].reports));
    check(frees > 20, $sformatf("%0d slots freed", frees));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "unit-cta failed");
    $finish(0);
  end

  initial begin
    #1ms;
    $display("FAIL: timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "unit-cta timed out");
  end

endmodule
