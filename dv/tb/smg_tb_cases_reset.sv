module smg_tb_cases_reset
  import smg_pkg::*;
  import smg_tb_pkg::*;
#(
    parameter realtime Period = 2.778ns,
    parameter bit ICACHE_EN = 1'b1
) (
    input logic     clk_i,
    input logic     rst_ni,
    input axi_req_t dma_req_i,
    input axi_rsp_t dma_rsp_i,
    input axi_req_t mem_req_i,
    input axi_rsp_t mem_rsp_i
);

  // handshake outputs of both ports: bits 0-4 of the slave, 5-9 of the master
  localparam int Outputs = 10;
  localparam logic [Outputs-1:0] Readies = 10'b11_0000_0111;
  localparam int ReleaseEdge = 4;
  localparam longint Never = 64'h7FFF_FFFF_FFFF_FFFF;

  localparam int Resets = 48;
  localparam int PrintMax = 20;
  localparam int TcmRows = int'((DMA_TCM_HI - DMA_TCM_LO) / 32);
  localparam logic [3:0] ProbeReadId = 4'd3;
  localparam logic [3:0] ProbeWriteId = 4'd2;

  typedef enum int {
    AT_W_OFFERED,
    AT_W_MIDBURST,
    AT_W_TAKEN,
    AT_R_HELD,
    AT_B_HELD,
    AT_R_MIDBURST,
    AT_DMA_FULL,
    AT_REFILL,
    AT_UNCACHED,
    AT_MASTER_WAITING,
    AT_MASTER_RESPONSE,
    AT_ANY
  } when_e;
  localparam int Whens = 12;

  logic [Outputs-1:0] outputs;
  assign outputs = {
    mem_req_i.b_ready,
    mem_req_i.r_ready,
    mem_req_i.w_valid,
    mem_req_i.aw_valid,
    mem_req_i.ar_valid,
    dma_rsp_i.r_valid,
    dma_rsp_i.b_valid,
    dma_rsp_i.ar_ready,
    dma_rsp_i.w_ready,
    dma_rsp_i.aw_ready
  };

  function automatic string output_name(int i);
    case (i)
      0: return "slave AWREADY";
      1: return "slave WREADY";
      2: return "slave ARREADY";
      3: return "slave BVALID";
      4: return "slave RVALID";
      5: return "master ARVALID";
      6: return "master AWVALID";
      7: return "master WVALID";
      8: return "master RREADY";
      default: return "master BREADY";
    endcase
  endfunction

  function automatic string when_name(when_e when);
    case (when)
      AT_W_OFFERED: return "a DMA W beat offered with WREADY high";
      AT_W_MIDBURST: return "a DMA write mid-burst with WREADY high";
      AT_W_TAKEN: return "a DMA W beat taken at the edge before";
      AT_R_HELD: return "a DMA R beat held by RREADY low";
      AT_B_HELD: return "a DMA B held by BREADY low";
      AT_R_MIDBURST: return "a DMA read mid-burst";
      AT_DMA_FULL: return "eight DMA transactions open";
      AT_REFILL: return "an instruction refill outstanding";
      AT_UNCACHED: return "an uncached access outstanding";
      AT_MASTER_WAITING: return "a master address or beat waiting for its ready";
      AT_MASTER_RESPONSE: return "a master R or B presented";
      default: return "any cycle";
    endcase
  endfunction

  // times in picoseconds; the clock toggles every half period from time 0, so rising edges fall at
  // odd multiples of the half period
  function automatic longint to_ps(realtime t);
    return longint'(t / 1ps);
  endfunction

  function automatic longint half_ps();
    return to_ps(Period / 2);
  endfunction

  function automatic longint period_ps();
    return 2 * half_ps();
  endfunction

  function automatic longint since_edge(longint t);
    return t < half_ps() ? t + half_ps() : (t - half_ps()) % period_ps();
  endfunction

  function automatic bit at_edge(longint t);
    return t >= half_ps() && since_edge(t) == 0;
  endfunction

  function automatic longint edge_at_or_before(longint t);
    return t - since_edge(t);
  endfunction

  // handshake outputs: every change must fall on a rising edge or at the assertion of rst_ni, and
  // none may rise between the assertion and the edge at which the ports leave reset
  bit watching = 1'b0;
  longint assert_ps = -1;
  longint quiet_until = Never;
  longint first_rise[Outputs];
  logic [Outputs-1:0] early_mask = '0;
  longint early_at[Outputs];
  logic [Outputs-1:0] outputs_q;
  longint changes_at_edges = 0;
  longint changes_at_assertions = 0;
  int changes_between = 0;

  // An assertion in the time step of an edge lets the flip-flops take that edge first, so an
  // output may pulse within that time step; such a pulse is not a rise.
  always @(outputs) begin
    longint now;
    longint gap;
    bit edge_step;
    now = to_ps($realtime);
    gap = since_edge(now);
    edge_step = now == assert_ps && gap == 0;
    if (watching) begin
      for (int i = 0; i < Outputs; i++) begin
        string name;
        if (outputs[i] === outputs_q[i]) continue;
        name = output_name(i);
        if (now == assert_ps) changes_at_assertions++;
        else if (at_edge(now)) changes_at_edges++;
        else begin
          changes_between++;
          if (changes_between <= PrintMax) begin
            note_fail($sformatf(
                      "%s changed to %b %0d ps after a rising edge of clk_i", name, outputs[i], gap
                      ));
          end
        end
        if (outputs[i] !== 1'b0 && now < quiet_until && !edge_step && !early_mask[i]) begin
          early_mask[i] = 1'b1;
          early_at[i]   = now;
        end
        if (outputs[i] === 1'b1 && first_rise[i] < 0) first_rise[i] = now;
      end
    end
    outputs_q = outputs;
  end

  function automatic string mask_names(logic [Outputs-1:0] mask);
    string text;
    text = "";
    for (int i = 0; i < Outputs; i++) begin
      if (mask[i]) text = {text, text == "" ? "" : ", ", output_name(i)};
    end
    return text;
  endfunction

  function automatic string not_low();
    logic [Outputs-1:0] mask;
    for (int i = 0; i < Outputs; i++) mask[i] = outputs[i] !== 1'b0;
    return mask_names(mask);
  endfunction

  function automatic void watch_from(longint quiet);
    quiet_until = quiet;
    early_mask  = '0;
    for (int i = 0; i < Outputs; i++) first_rise[i] = -1;
  endfunction

  // With flip_on set, every AXI input of the core is inverted in the middle of the high phase and
  // restored well before the next edge, so an output that follows an input between edges shows.
  bit flip_on = 1'b0;

  always @(posedge clk_i) begin
    if (flip_on) begin
      #(Period / 8);
      tb_top.axi_m_rsp_flip = '1;
      tb_top.axi_s_req_flip = '1;
      #(Period / 4);
      tb_top.axi_m_rsp_flip = '0;
      tb_top.axi_s_req_flip = '0;
    end
  end

  // handshakes after a release: the probes of the DMA master, and the first transfer of the master
  bit tracking = 1'b0;
  longint first_ar = -1;
  longint first_aw = -1;
  longint first_w = -1;
  longint first_r = -1;
  longint first_b = -1;
  logic [3:0] first_r_id;
  axi_resp_e first_r_resp;
  int first_r_beats;
  bit first_r_last;
  logic [3:0] first_b_id;
  axi_resp_e first_b_resp;
  int probe_peek_in = -1;
  word_t probe_addr;
  logic [ROW_W-1:0] probe_data;
  int probe_rows_checked = 0;

  int master_state = 0;
  logic [3:0] master_id;
  longint master_accepted;
  int master_firsts_done = 0;

  always @(posedge clk_i) begin
    longint now;
    now = to_ps($realtime);
    if (tracking && rst_ni) begin
      if (first_ar < 0 && dma_req_i.ar_valid && dma_rsp_i.ar_ready) first_ar = now;
      if (first_aw < 0 && dma_req_i.aw_valid && dma_rsp_i.aw_ready) first_aw = now;
      if (first_w < 0 && dma_req_i.w_valid && dma_rsp_i.w_ready) first_w = now;
      if (dma_rsp_i.r_valid && dma_req_i.r_ready && (first_r < 0 || !first_r_last)) begin
        if (first_r < 0) begin
          first_r = now;
          first_r_id = dma_rsp_i.r.id;
          first_r_resp = dma_rsp_i.r.resp;
          first_r_beats = 0;
        end
        first_r_beats++;
        first_r_last = dma_rsp_i.r.last;
        if (dma_rsp_i.r.resp != AXI_RESP_OKAY) first_r_resp = dma_rsp_i.r.resp;
      end
      if (first_b < 0 && dma_rsp_i.b_valid && dma_req_i.b_ready) begin
        first_b = now;
        first_b_id = dma_rsp_i.b.id;
        first_b_resp = dma_rsp_i.b.resp;
        probe_peek_in = 3;
      end

      // A write to the probe row can be taken only after the probe's B and needs more than three
      // cycles to reach memory, so the row holds the probe's data three edges after the B.
      if (probe_peek_in == 0) begin
        check(row_now(probe_addr) == probe_data, $sformatf(
              "the probe write to %08h taken in the first cycle after the release is in memory",
              probe_addr
              ));
        probe_rows_checked++;
      end
      if (probe_peek_in >= 0) probe_peek_in--;

      case (master_state)
        0: begin
          if (mem_req_i.ar_valid && mem_rsp_i.ar_ready) begin
            master_state = 1;
            master_id = mem_req_i.ar.id;
            master_accepted = cycle;
          end else if (mem_req_i.aw_valid && mem_rsp_i.aw_ready) begin
            master_state = 2;
            master_accepted = cycle;
          end
        end
        1: begin
          if (mem_rsp_i.r_valid && mem_req_i.r_ready && mem_rsp_i.r.id == master_id &&
              mem_rsp_i.r.last) begin
            master_state = 3;
            master_firsts_done++;
          end
        end
        2: begin
          if (mem_rsp_i.b_valid && mem_req_i.b_ready) begin
            master_state = 3;
            master_firsts_done++;
          end
        end
        default: ;
      endcase
    end
  end

  // memory images: as loaded, and as frozen at the second edge of a reset

  logic [ROW_W-1:0] image[HALF_BANKS][HB_ROWS];
  logic [ROW_W-1:0] tcm_image[TcmRows];
  logic [ROW_W-1:0] frozen[HALF_BANKS][HB_ROWS];
  logic [ROW_W-1:0] tcm_frozen[TcmRows];

  function automatic logic [ROW_W-1:0] row_now(word_t a);
    if (in_ptcm(a)) return tb_top.u_core.u_imem.u_ptcm.u_ram.mem_q[(a-PTCM_BASE)/32];
    return tb_top.hb_peek(2 * int'(a[17:16]) + int'(a[5]), int'(a[15:6]));
  endfunction

  function automatic void save_image();
    for (int h = 0; h < HALF_BANKS; h++)
    for (int r = 0; r < HB_ROWS; r++) image[h][r] = tb_top.hb_peek(h, r);
    for (int r = 0; r < TcmRows; r++) tcm_image[r] = row_now(DMA_TCM_LO + 32 * r);
  endfunction

  function automatic void freeze();
    for (int h = 0; h < HALF_BANKS; h++)
    for (int r = 0; r < HB_ROWS; r++) frozen[h][r] = tb_top.hb_peek(h, r);
    for (int r = 0; r < TcmRows; r++) tcm_frozen[r] = row_now(DMA_TCM_LO + 32 * r);
  endfunction

  // rows that differ from the image given: data memory and the TCM window of DMA
  function automatic int rows_changed(bit since_load, output word_t first);
    int n;
    n = 0;
    first = '0;
    for (int h = 0; h < HALF_BANKS; h++) begin
      for (int r = 0; r < HB_ROWS; r++) begin
        if (tb_top.hb_peek(h, r) !== (since_load ? image[h][r] : frozen[h][r])) begin
          if (n == 0) first = (h / 2) * 32'h1_0000 + r * 64 + (h % 2) * 32;
          n++;
        end
      end
    end
    for (int r = 0; r < TcmRows; r++) begin
      if (row_now(DMA_TCM_LO + 32 * r) !== (since_load ? tcm_image[r] : tcm_frozen[r])) begin
        if (n == 0) first = DMA_TCM_LO + 32 * r;
        n++;
      end
    end
    return n;
  endfunction

  // a byte of DMA's range as the DMA master's model has it: written by a finished burst, or loaded
  function automatic byte unsigned model_byte(word_t a);
    logic [ROW_W-1:0] row;
    if (tb_top.u_dma.sh.exists(a)) return tb_top.u_dma.sh[a];
    if (in_ptcm(a)) row = tcm_image[(a-DMA_TCM_LO)/32];
    else row = image[2*int'(a[17:16])+int'(a[5])][int'(a[15:6])];
    return row[8*a[4:0]+:8];
  endfunction

  function automatic bit dma_range(word_t a);
    if (a >= tb_top.u_dma.win_lo && a < tb_top.u_dma.win_hi) return 1'b1;
    return tb_top.u_dma.tcm_on && a >= DMA_TCM_LO && a < DMA_TCM_HI;
  endfunction

  // totals
  int hits[Whens];
  int beats_landed = 0;
  int beats_dropped = 0;
  int beats_in_slice = 0;
  int resets_done = 0;

  // The beats taken before the reset whose burst had no B: each must be written whole or not at
  // all, and not at all if it or its AW was still in a port slice at the assertion (taken at the
  // last edge at or before it) or its burst answers DECERR. Every other byte of DMA's range must
  // hold the model's value.
  function automatic void check_dma_range(longint last_edge, int k);
    bit covered[int unsigned];
    int bad;
    word_t bad_first;
    bad = 0;
    bad_first = '0;
    foreach (tb_top.u_dma.reset_beats[i]) begin
      beat_note_t b;
      logic [ROW_W-1:0] row;
      int fresh;
      int kept;
      int neither;
      string drop_reason;
      b = tb_top.u_dma.reset_beats[i];
      row = row_now(b.addr);
      fresh = 0;
      kept = 0;
      neither = 0;
      drop_reason = "";
      if (b.expect_err) drop_reason = "its burst answers DECERR";
      else if (to_ps(b.taken) >= last_edge) drop_reason = "it was in the W slice at the assertion";
      else if (b.aw_taken < 0.0) drop_reason = "its AW had not been taken";
      else if (to_ps(b.aw_taken) >= last_edge)
        drop_reason = "its AW was in the AW slice at the assertion";
      if (to_ps(b.taken) >= last_edge && !b.expect_err) beats_in_slice++;
      for (int j = 0; j < 32; j++) begin
        byte unsigned old_byte;
        byte unsigned new_byte;
        byte unsigned now_byte;
        if (!b.strb[j] || !dma_range(b.addr + j)) continue;
        covered[b.addr+j] = 1'b1;
        old_byte = model_byte(b.addr + j);
        new_byte = b.data[8*j+:8];
        now_byte = row[8*j+:8];
        if (now_byte != old_byte && now_byte != new_byte) neither++;
        else if (new_byte != old_byte) begin
          if (now_byte == new_byte) fresh++;
          else kept++;
        end
      end
      check(neither == 0, $sformatf(
            "reset %0d: %0d bytes of the DMA beat to %08h hold neither its data nor the old data",
            k,
            neither,
            b.addr
            ));
      check(fresh == 0 || kept == 0, $sformatf(
            "reset %0d: the DMA beat to %08h taken before the reset was written in part (%0d bytes new, %0d old)",
            k,
            b.addr,
            fresh,
            kept
            ));
      check(fresh == 0 || drop_reason == "", $sformatf(
            "reset %0d: the DMA beat to %08h was written although %s", k, b.addr, drop_reason));
      if (fresh > 0) beats_landed++;
      else if (kept > 0) beats_dropped++;
    end

    for (word_t r = tb_top.u_dma.win_lo; r < tb_top.u_dma.win_hi; r += 32) begin
      logic [ROW_W-1:0] row;
      row = row_now(r);
      for (int j = 0; j < 32; j++) begin
        if (covered.exists(r + j) || row[8*j+:8] == model_byte(r + j)) continue;
        if (bad == 0) bad_first = r + j;
        bad++;
      end
    end
    if (tb_top.u_dma.tcm_on) begin
      for (word_t r = DMA_TCM_LO; r < DMA_TCM_HI; r += 32) begin
        logic [ROW_W-1:0] row;
        row = row_now(r);
        for (int j = 0; j < 32; j++) begin
          if (covered.exists(r + j) || row[8*j+:8] == model_byte(r + j)) continue;
          if (bad == 0) bad_first = r + j;
          bad++;
        end
      end
    end
    check(bad == 0, $sformatf(
          "reset %0d: %0d bytes of DMA's range that no open write covers changed, the first at %08h",
          k,
          bad,
          bad_first
          ));
  endfunction

  // the probe write that the DMA master presents through the reset, made again at each edge of it
  function automatic void note_probe();
    probe_addr = tb_top.u_dma.aw_txn.ax.addr;
    probe_data = tb_top.u_dma.aw_txn.data[0];
  endfunction

  // traffic: DMA reads and writes with R and B backpressure, and the program's refills and uncached
  // accesses against a memory that is ready at once after each reset
  function automatic void traffic(int k);
    tb_top.u_dma.mode = DMA_RANDOM;
    tb_top.u_dma.issue_pct = 60;
    tb_top.u_dma.ready_pct = 50;
    tb_top.u_dma.w_gap_pct = 20;
    tb_top.u_dma.tcm_on = tb_top.tcm_window_free();
    tb_top.u_axi_mem.ready_pct = 60;
    tb_top.u_axi_mem.latency_max = 6;
    tb_top.u_axi_mem.slow = k % 3 == 1;
    tb_top.u_axi_mem.eager_cycles = 40;
  endfunction

  function automatic bit met(when_e when);
    longint last_taken;
    last_taken = tb_top.u_dma.w_open.size() == 0 ? -1 : to_ps(tb_top.u_dma.w_open[$].taken);
    case (when)
      AT_W_OFFERED: return dma_req_i.w_valid && dma_rsp_i.w_ready;
      AT_W_MIDBURST: begin
        foreach (tb_top.u_dma.w_open[i]) begin
          if (tb_top.u_dma.w_open[i].serial == tb_top.u_dma.w_serial_q)
            return dma_req_i.w_valid && dma_rsp_i.w_ready;
        end
        return 1'b0;
      end
      AT_W_TAKEN: return last_taken == edge_at_or_before(to_ps($realtime));
      AT_R_HELD: return dma_rsp_i.r_valid && !dma_req_i.r_ready;
      AT_B_HELD: return dma_rsp_i.b_valid && !dma_req_i.b_ready;
      AT_R_MIDBURST: return tb_top.u_dma.rd_q.size() != 0 && tb_top.u_dma.rd_q[0].beats_done > 0;
      AT_DMA_FULL: return tb_top.u_dma.open_txn >= DMA_OUTSTANDING;
      AT_REFILL: return tb_top.u_axi_mem.outstanding_rd[0] > 0;
      AT_UNCACHED: return tb_top.u_axi_mem.outstanding_rd[1] + tb_top.u_axi_mem.outstanding_wr > 0;
      AT_MASTER_WAITING:
      return (mem_req_i.ar_valid && !mem_rsp_i.ar_ready) ||
          (mem_req_i.aw_valid && !mem_rsp_i.aw_ready) || (mem_req_i.w_valid && !mem_rsp_i.w_ready);
      AT_MASTER_RESPONSE: return mem_rsp_i.r_valid || mem_rsp_i.b_valid;
      default: return 1'b1;
    endcase
  endfunction

  // offset of the assertion after the edge just passed; 0 asserts in the time step of the edge,
  // once the edge has been taken, and an assertion stays 2 ps clear of the next edge so that it
  // can be checked before that edge
  function automatic realtime assert_offset(int k);
    case (k % 9)
      0: return 0.0;
      1: return 1ps;
      2: return 2ps;
      3: return Period / 4;
      4: return Period / 2;
      5: return Period / 2 + 1ps;
      6: return Period - 3ps;
      7: return Period - 2ps;
      default: return ($urandom_range(int'(period_ps()) - 3) + 1) * 1ps;
    endcase
  endfunction

  function automatic realtime release_phase(int k);
    case (k % 5)
      0: return 1ps;
      1: return 2ps;
      2: return Period / 2;
      3: return Period - 1ps;
      default: return ($urandom_range(int'(period_ps()) - 2) + 1) * 1ps;
    endcase
  endfunction

  // Releases rst_ni at phase after the last edge (now 1 ps past it). The readies of both ports
  // rise exactly at the fourth edge, nothing rises earlier, memory is still as loaded, and the
  // probes of the DMA master that wait on AR, AW and W are taken at the fifth edge.
  task automatic release_ports(realtime phase, int n);
    longint base;
    longint leave;
    word_t first;
    int n_rows;
    string names;
    int early;
    int taken[3];
    base  = edge_at_or_before(to_ps($realtime));
    leave = base + ReleaseEdge * period_ps();
    #(phase - 1ps);
    check(early_mask == '0, $sformatf(
          "release %0d: %s rose while rst_ni was low", n, mask_names(early_mask)));
    watch_from(leave);
    first_ar = -1;
    first_aw = -1;
    first_w = -1;
    first_r = -1;
    first_b = -1;
    first_r_last = 1'b0;
    probe_peek_in = -1;
    master_state = 0;
    tracking = 1'b1;
    note_probe();
    lockstep_on  = 1'b1;
    tb_top.rst_n = 1'b1;

    repeat (ReleaseEdge) @(posedge clk_i);
    #1ps;
    for (int i = 0; i < Outputs; i++) begin
      string name;
      int at;
      if (!Readies[i]) continue;
      name = output_name(i);
      at   = edge_index(first_rise[i], base);
      check(first_rise[i] == leave && outputs[i] === 1'b1, $sformatf(
            "release %0d: %s first rose at edge %0d after the release, expected %0d",
            n,
            name,
            at,
            ReleaseEdge
            ));
    end
    names = mask_names(early_mask);
    early = first_early(base);
    check(early_mask == '0, $sformatf(
          "release %0d: %s rose before edge %0d after the release (the first at edge %0d)",
          n,
          names,
          ReleaseEdge,
          early
          ));
    check(outputs[4:3] === 2'b00, $sformatf(
          "release %0d: BVALID and RVALID %b at edge %0d after the release",
          n,
          outputs[4:3],
          ReleaseEdge
          ));
    n_rows = rows_changed(1'b1, first);
    check(n_rows == 0, $sformatf(
          "release %0d: %0d rows differ from the image loaded during the reset at edge %0d after the release, the first at %08h",
          n,
          n_rows,
          ReleaseEdge,
          first
          ));

    @(posedge clk_i);
    #1ps;
    taken = '{edge_index(first_ar, base), edge_index(first_aw, base), edge_index(first_w, base)};
    check(taken[0] == ReleaseEdge + 1 && taken[1] == ReleaseEdge + 1 && taken[2] == ReleaseEdge + 1,
          $sformatf(
          "release %0d: the DMA probes were taken at edges AR %0d, AW %0d, W %0d after the release, expected %0d",
          n,
          taken[0],
          taken[1],
          taken[2],
          ReleaseEdge + 1
          ));
  endtask

  function automatic int edge_index(longint t, longint base);
    return t < 0 ? -1 : int'((t - base) / period_ps());
  endfunction

  function automatic int first_early(longint base);
    longint t;
    t = Never;
    for (int i = 0; i < Outputs; i++) if (early_mask[i] && early_at[i] < t) t = early_at[i];
    return t == Never ? -1 : edge_index(edge_at_or_before(t), base);
  endfunction

  // the probes and the first master transfer of the run since the last release
  function automatic void check_since_release(int n);
    check(
        first_r >= 0 && first_r_last && first_r_id == ProbeReadId &&
              first_r_resp == AXI_RESP_OKAY && first_r_beats == 2 && first_r > first_ar,
        $sformatf(
        "release %0d: the first DMA read answered after the release is the probe read (id %0d, %0d beats, response %0d)",
        n,
        first_r_id,
        first_r_beats,
        first_r_resp
        ));
    check(
        first_b >= 0 && first_b_id == ProbeWriteId && first_b_resp == AXI_RESP_OKAY &&
              first_b > first_aw,
        $sformatf(
        "release %0d: the first DMA write answered after the release is the probe write (id %0d, response %0d)",
        n,
        first_b_id,
        first_b_resp
        ));
    check(!(master_state inside {1, 2}) || cycle - master_accepted < 2000, $sformatf(
          "release %0d: the first AXI master transfer after the release is unanswered after %0d cycles",
          n,
          cycle - master_accepted
          ));
  endfunction

  // rst_ni at the chosen offset; the ports are quiet 1 ps later, DMA's range holds the model's
  // bytes or whole open beats at the second edge, nothing changes after it, and a new program is
  // loaded before the release
  task automatic core_reset(int k, when_e when, realtime offset, int hold, realtime phase);
    longint last_edge;
    word_t first;
    int n;
    string names;
    if (offset == 0.0) begin
      @(posedge clk_i);
      #0;
    end else #(offset - 1ps);
    check_since_release(k);
    tracking  = 1'b0;
    assert_ps = to_ps($realtime);
    last_edge = edge_at_or_before(assert_ps);
    watch_from(Never);
    lockstep_on  = 1'b0;
    tb_top.rst_n = 1'b0;

    #1ps;
    names = not_low();
    check(names == "", $sformatf(
          "reset %0d: %s not low 1 ps after the assertion of rst_ni, %0d ps after an edge",
          k,
          names,
          since_edge(
              assert_ps
          )
          ));

    repeat (2) @(posedge clk_i);
    #1ps;
    check_dma_range(last_edge, k);
    freeze();
    repeat (hold - 2) @(posedge clk_i);
    #1ps;
    n = rows_changed(1'b0, first);
    check(n == 0, $sformatf(
          "reset %0d: %0d rows changed after the second edge of the reset, the first at %08h",
          k,
          n,
          first
          ));
    $display(
        "%s: reset %0d with %s, %0d ps after an edge, held %0d edges, released %0d ps after an edge; %0d open beats",
        test_name, k, when_name(when), since_edge(assert_ps), hold, to_ps(phase),
        tb_top.u_dma.reset_beats.size());

    seed += 100;
    tb_top.load_program();
    traffic(k + 1);
    save_image();
    release_ports(phase, k + 1);
    resets_done++;
  endtask

  task automatic run_reset_ports();
    int done;
    tb_top.program_name = "random_long";
    tb_top.u_dma.probe_reset = 1'b1;
    tb_top.u_dma.probe_write = 1'b1;
    fork
      tb_top.power_on();
      // At power-on a flip-flop behind an internal reset net that starts at its reset value sees
      // no falling edge in the simulator and keeps its random start value until the first clock
      // edge, so the power-on check is made after that edge.
      begin
        string names;
        #2ps;
        @(posedge clk_i);
        #1ps;
        names = not_low();
        check(names == "", {names, " not low after the first clock edge of the power-on reset"});
        assert_ps = 1;
        watch_from(Never);
        outputs_q = outputs;
        watching  = 1'b1;
      end
    join
    tb_top.load_program();
    traffic(0);
    save_image();
    flip_on = 1'b1;
    release_ports(release_phase(Resets), 0);

    for (int k = 0; k < Resets && !stop_request; k++) begin
      when_e when;
      bit found;
      when = when_e'(k % Whens);
      if (when == AT_REFILL && !ICACHE_EN) when = AT_ANY;
      found = 1'b0;
      repeat ($urandom_range(400, 60)) @(posedge clk_i);
      for (int i = 0; i < 5000 && !found && !stop_request; i++) begin
        @(posedge clk_i);
        #1ps;
        found = met(when);
      end
      if (found) hits[when]++;
      core_reset(k, when, assert_offset(k), 3 + k % 4, release_phase(k));
    end

    repeat (200) @(posedge clk_i);
    check_since_release(Resets);
    tb_top.u_dma.probe_reset = 1'b0;
    tb_top.u_dma.probe_write = 1'b0;
    tb_top.wait_done(done);
    tb_top.u_dma.drain();
    if (!stop_request) tb_top.u_dma.sweep();
    tb_top.end_of_program(done);

    $display(
        "%s: %0d resets; handshake outputs changed %0d times at edges, %0d at assertions, %0d between edges",
        test_name, resets_done, changes_at_edges, changes_at_assertions, changes_between);
    $display(
        "%s: open DMA beats at the resets: %0d written, %0d not, %0d of them in the W slice; %0d probe rows checked, %0d first master transfers answered",
        test_name, beats_landed, beats_dropped, beats_in_slice, probe_rows_checked,
        master_firsts_done);
    for (int w = 0; w < Whens; w++) begin
      if (w == AT_REFILL && !ICACHE_EN) continue;
      $display("%s: met %0d times: %s", test_name, hits[w], when_name(when_e'(w)));
      check(hits[w] > 0, $sformatf("a reset met %s", when_name(when_e'(w))));
    end
    check(changes_between == 0, $sformatf(
          "no handshake output changed between clock edges (%0d did)", changes_between));
    check(beats_landed + beats_dropped > 0 && beats_in_slice > 0,
          "resets met open DMA beats, some of them in the W slice");
    check(master_firsts_done > 0, "the first AXI master transfer after a release was answered");
  endtask

endmodule

bind tb_top smg_tb_cases_reset #(
    .Period   (Period),
    .ICACHE_EN(ICACHE_EN)
) u_cases_reset (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .dma_req_i(axi_s_req),
    .dma_rsp_i(axi_s_rsp),
    .mem_req_i(axi_m_req),
    .mem_rsp_i(axi_m_rsp)
);
