module smg_tb_dma
  import smg_pkg::*;
  import smg_tb_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    output axi_req_t req_o,
    input  axi_rsp_t rsp_i
);

  typedef struct {
    bit write;
    bit word;
    bit expect_err;
    axi_ax_t ax;
    int beats_done;
    longint start;
    logic [255:0] data[$];
    logic [31:0] strb[$];
    bit ecc_en;
    int ecc_token;
    int ecc_nce;
    int ecc_nue;
    bit ecc_ce[$];
    bit ecc_ue[$];
    int serial;
  } txn_t;

  // traffic shape, set by the test
  dma_mode_e mode = DMA_OFF;
  int max_outstanding = 8;
  int issue_pct = 30;
  int ready_pct = 80;
  int w_gap_pct = 10;
  int err_pct = 5;
  int partial_pct = 20;
  word_t win_lo = DMA_WIN_LO;
  word_t win_hi = DMA_WIN_HI;
  bit tcm_on = 1'b0;
  word_t stream_lo = DMA_WIN_LO;
  word_t stream_hi = DMA_WIN_HI;
  bit probe_reset = 1'b0;
  bit probe_write = 1'b0;
  bit read_at_release = 1'b0;
  bit full_strobes_only = 1'b0;
  bit stream_read = 1'b0;
  bit hold_responses = 1'b0;
  int take_b = 0;
  int take_r = 0;
  word_t word_addr = DMA_WIN_LO;
  bit allowed[word_t];
  int word_seq = 0;

  bit trace = 1'b0;

  // results
  longint reads_done = 0;
  longint writes_done = 0;
  longint beats_checked = 0;
  longint w_beats = 0;
  longint r_beats = 0;
  int open_txn = 0;
  int max_open = 0;
  longint accept_cycles[$];
  longint done_cycles[$];
  longint errors_seen = 0;
  longint ecc_read_errors = 0;
  longint ecc_write_errors = 0;
  int max_w_stall = 0;
  int w_stall = 0;
  int max_ar_stall = 0;
  int ar_stall = 0;
  bit release_read_ok = 1'b0;
  bit release_read_seen = 1'b0;
  // the read presented at the release of a reset
  int release_serial = -1;

  axi_req_t req_q;
  assign req_o = req_q;

  byte unsigned sh[int unsigned];
  bit unknown[int unsigned];
  int rows_rd[int unsigned];
  int rows_wr[int unsigned];
  txn_t rd_q[$];
  txn_t wr_q[$];
  txn_t ar_txn;
  txn_t aw_txn;
  txn_t directed_q[$];
  logic [255:0] wq_data[$];
  logic [31:0] wq_strb[$];
  logic wq_last[$];
  word_t wq_addr[$];
  int wq_serial[$];
  int in_flight = 0;
  int serial_next = 0;

  // the beat on W, and the beats taken whose burst has no B yet; at a reset the beats taken are
  // kept in reset_beats for the test
  word_t w_addr_q;
  int w_serial_q;
  beat_note_t w_open[$];
  realtime aw_taken[int];
  beat_note_t reset_beats[$];
  bit in_reset = 1'b0;
  word_t stream_next;
  bit was_reset = 1'b0;
  word_t sweep_next;
  word_t sweep_hi;

  function automatic byte unsigned initial_byte(int unsigned a);
    if (in_ptcm(a)) return 8'(smg_dpi_tcm_word((a - PTCM_BASE) & ~32'h3) >> (8 * (a & 3)));
    return 8'(smg_dpi_dmem_word(a & ~32'h3) >> (8 * (a & 3)));
  endfunction

  function automatic byte unsigned expect_byte(int unsigned a);
    if (sh.exists(a)) return sh[a];
    return initial_byte(a);
  endfunction

  // memory was loaded again from the image
  function automatic void forget();
    sh.delete();
    unknown.delete();
  endfunction

  function automatic word_t beat_addr(axi_ax_t ax, int beat);
    int unsigned bytes;
    int unsigned wrap;
    word_t start;
    bytes = 1 << ax.size;
    start = (ax.addr / bytes) * bytes;
    if (ax.burst == AXI_BURST_WRAP) begin
      wrap = bytes * (int'(ax.len) + 1);
      return (start / wrap) * wrap + ((start + beat * bytes) % wrap);
    end
    if (beat == 0) return ax.addr;
    return start + beat * bytes;
  endfunction

  // byte lanes of one beat
  function automatic logic [31:0] lanes(axi_ax_t ax, int beat);
    word_t a;
    int unsigned lo;
    int unsigned hi;
    logic [31:0] m;
    a  = beat_addr(ax, beat);
    lo = a % 32;
    hi = ((a / (1 << ax.size)) * (1 << ax.size)) % 32 + (1 << ax.size);
    m  = '0;
    for (int i = 0; i < 32; i++) m[i] = i >= lo && i < hi;
    return m;
  endfunction

  function automatic word_t txn_lo(axi_ax_t ax);
    word_t lo;
    lo = ax.addr;
    for (int b = 0; b <= int'(ax.len); b++) if (beat_addr(ax, b) < lo) lo = beat_addr(ax, b);
    return {lo[31:5], 5'd0};
  endfunction

  function automatic word_t txn_hi(axi_ax_t ax);
    word_t hi;
    hi = ax.addr;
    for (int b = 0; b <= int'(ax.len); b++) if (beat_addr(ax, b) > hi) hi = beat_addr(ax, b);
    return {hi[31:5], 5'd0} + 32;
  endfunction

  function automatic bit in_range(word_t a);
    return in_dmem(a) || in_ptcm(a);
  endfunction

  function automatic bit whole_in_range(axi_ax_t ax);
    for (int b = 0; b <= int'(ax.len); b++) begin
      word_t a;
      logic [31:0] m;
      a = {beat_addr(ax, b) [31:5], 5'd0};
      m = lanes(ax, b);
      for (int i = 0; i < 32; i++) if (m[i] && !in_range(a + i)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit conflicts(bit write, axi_ax_t ax);
    for (word_t r = txn_lo(ax); r < txn_hi(ax); r += 32) begin
      if (rows_wr.exists(r) && rows_wr[r] != 0) return 1'b1;
      if (write && rows_rd.exists(r) && rows_rd[r] != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void mark_rows(bit write, axi_ax_t ax, int delta);
    for (word_t r = txn_lo(ax); r < txn_hi(ax); r += 32) begin
      if (write) begin
        if (!rows_wr.exists(r)) rows_wr[r] = 0;
        rows_wr[r] += delta;
      end else begin
        if (!rows_rd.exists(r)) rows_rd[r] = 0;
        rows_rd[r] += delta;
      end
    end
  endfunction

  function automatic axi_ax_t random_ax(bit write);
    axi_ax_t ax;
    int unsigned bytes;
    word_t lo;
    word_t hi;
    int kind;
    ax = '0;
    ax.id = 4'($urandom_range(15));
    ax.size = $urandom_range(99) < 60 ? 3'd5 : 3'($urandom_range(4, 2));
    bytes = 1 << ax.size;
    if ($urandom_range(99) < 25) begin
      ax.burst = AXI_BURST_WRAP;
      ax.len   = 8'((2 << $urandom_range(3)) - 1);
    end else begin
      ax.burst = AXI_BURST_INCR;
      ax.len   = 8'($urandom_range(15));
    end
    lo = win_lo;
    hi = win_hi;
    if (tcm_on && $urandom_range(3) == 0) begin
      lo = DMA_TCM_LO;
      hi = DMA_TCM_HI;
    end
    kind = $urandom_range(99) < err_pct ? 1 + $urandom_range(2) : 0;
    if (kind == 2 && hi != DMEM_BASE + DMEM_SIZE && hi != PTCM_BASE + PTCM_SIZE) kind = 1;
    case (kind)
      1: ax.addr = 32'h0005_0000 + ($urandom_range(32'h7FFF) & ~32'h3);
      2: ax.addr = hi - 32 * (1 + $urandom_range(3)) + 4 * $urandom_range(7);
      3: ax.addr = 32'h1000_0000 + ($urandom_range(32'hFFFF) & ~32'h3);
      default: ax.addr = lo + ($urandom_range(hi - lo - 1) & ~32'h3);
    endcase
    if (ax.burst == AXI_BURST_WRAP || $urandom_range(3) == 0) ax.addr = (ax.addr / bytes) * bytes;

    // stay inside the window and one 4 KB page, unless this burst is meant to leave the ranges
    if (kind == 0) begin
      while (ax.len != 0 && (txn_hi(
          ax
      ) > hi || (ax.burst == AXI_BURST_INCR &&
                 ((ax.addr / bytes) * bytes + bytes * (int'(ax.len) + 1) - 1) / 4096 !=
                 ax.addr / 4096))) begin
        ax.len = (ax.burst == AXI_BURST_WRAP) ? 8'((int'(ax.len) + 1) / 2 - 1) : ax.len - 1;
      end
      if (ax.burst == AXI_BURST_WRAP && ax.len == 0) ax.burst = AXI_BURST_INCR;
    end else if (kind == 2) begin
      ax.burst = AXI_BURST_INCR;
      ax.size  = 3'd5;
      ax.addr  = {ax.addr[31:5], 5'd0};
      ax.len   = 8'(7);
    end
    return ax;
  endfunction

  function automatic txn_t make_txn(bit write, axi_ax_t ax);
    txn_t t;
    t.write = write;
    t.word = 1'b0;
    t.ax = ax;
    t.expect_err = !whole_in_range(ax);
    t.beats_done = 0;
    t.start = cycle;
    t.serial = serial_next++;
    if (write) begin
      for (int b = 0; b <= int'(ax.len); b++) begin
        logic [255:0] d;
        logic [ 31:0] s;
        for (int i = 0; i < 8; i++) d[32*i+:32] = $urandom();
        s = lanes(ax, b);
        if (!full_strobes_only && $urandom_range(99) < partial_pct) s &= $urandom();
        t.data.push_back(d);
        t.strb.push_back(s);
      end
    end
    return t;
  endfunction

  // data-memory code: what a read or a partial-word write meets, from the flips the model holds

  function automatic word_t true_word(word_t a);
    word_t w;
    for (int b = 0; b < 4; b++) w[8*b+:8] = expect_byte(a + b);
    return w;
  endfunction

  // class of a read of one word (0 clean, 1 CE, 2 UE), the data returned, the data a repair that
  // may have happened returns instead, and the data as stored
  function automatic int word_view(word_t a, bit en, output word_t data, output word_t alt,
                                   output word_t stored, output bit sure);
    longint unsigned mask;
    int unsigned d;
    int unsigned al;
    int syn;
    int certain;
    int cls;
    data = true_word(a);
    alt = data;
    stored = data;
    sure = 1'b1;
    if (!in_dmem(a)) return 0;
    mask = smg_dpi_ecc_mask(a);
    if (mask[38:0] == 0) return 0;
    cls = smg_dpi_ecc_view(a, int'(en), data, d, al, syn, certain);
    stored = data ^ mask[31:0];
    data = d;
    alt = al;
    sure = certain != 0;
    return cls;
  endfunction

  // a read beat: its worst class, and two acceptable values of every byte it carries. A CE word in
  // a beat that answers SLVERR may come corrected or as stored.
  function automatic int beat_view(word_t row, logic [31:0] m, bit en, output logic [255:0] d0,
                                   output logic [255:0] d1, output bit ce, output bit ce_sure);
    int worst;
    int cls[8];
    word_t stored[8];
    worst = 0;
    ce = 1'b0;
    ce_sure = 1'b1;
    d0 = '0;
    d1 = '0;
    for (int w = 0; w < 8; w++) begin
      word_t data;
      word_t alt;
      bit sure;
      cls[w] = 0;
      if (m[4*w+:4] == '0) continue;
      cls[w] = word_view(row + 4 * w, en, data, alt, stored[w], sure);
      d0[32*w+:32] = data;
      d1[32*w+:32] = alt;
      if (cls[w] == 1) begin
        ce = 1'b1;
        ce_sure &= sure;
      end
      if (cls[w] > worst) worst = cls[w];
    end
    if (worst == 2) begin
      for (int w = 0; w < 8; w++) if (cls[w] == 1) d1[32*w+:32] = stored[w];
    end
    return worst;
  endfunction

  function automatic bit partial_word(logic [3:0] s);
    return s != '0 && s != 4'hF;
  endfunction

  // events the transaction may report, told to the model as it is accepted
  function automatic void ecc_issue(ref txn_t t, input bit write);
    int nce;
    int nue;
    nce = 0;
    nue = 0;
    t.ecc_en = smg_dpi_ecc_ctl() & 1;
    t.ecc_ce.delete();
    t.ecc_ue.delete();
    for (int b = 0; b <= int'(t.ax.len); b++) begin
      word_t row;
      bit ce;
      bit ue;
      row = {beat_addr(t.ax, b) [31:5], 5'd0};
      ce  = 1'b0;
      ue  = 1'b0;
      for (int w = 0; w < 8; w++) begin
        word_t data;
        word_t alt;
        word_t stored;
        bit sure;
        int cls;
        if (write ? !partial_word(t.strb[b][4*w+:4]) : lanes(t.ax, b) [4*w+:4] == '0) continue;
        cls = word_view(row + 4 * w, 1'b1, data, alt, stored, sure);
        if (cls == 1) ce = 1'b1;
        if (cls == 2) ue = 1'b1;
        if (write && cls == 1) nce++;
        if (write && cls == 2) nue++;
      end
      t.ecc_ce.push_back(ce);
      t.ecc_ue.push_back(ue);
      if (!write) begin
        nce += int'(ce);
        nue += int'(ue);
      end
    end
    t.ecc_nce   = nce;
    t.ecc_nue   = nue;
    t.ecc_token = smg_dpi_ecc_dma_issue(nce, nue);
  endfunction

  function automatic void apply_write(txn_t t);
    for (int b = 0; b <= int'(t.ax.len); b++) begin
      word_t row;
      row = {beat_addr(t.ax, b) [31:5], 5'd0};
      for (int i = 0; i < 32; i++) begin
        if (t.strb[b][i]) begin
          sh[row+i] = t.data[b][8*i+:8];
          if (unknown.exists(row + i)) unknown.delete(row + i);
        end
      end
    end
  endfunction

  function automatic void check_r(axi_r_t r);
    txn_t t;
    word_t a;
    word_t row;
    logic [31:0] m;
    if (rd_q.size() == 0) begin
      note_fail($sformatf("DMA: read beat with id %0d and no read outstanding", r.id));
      return;
    end
    t = rd_q[0];
    if (r.id != t.ax.id)
      note_fail($sformatf("DMA: read beat id %0d, oldest read has id %0d", r.id, t.ax.id));
    a   = beat_addr(t.ax, t.beats_done);
    row = {a[31:5], 5'd0};
    if (t.expect_err) begin
      if (r.resp != AXI_RESP_DECERR) begin
        note_fail($sformatf(
                  "DMA: read of %08h outside the ranges answered %0d, expected DECERR", a, r.resp));
      end else errors_seen++;
    end else if (t.word && r.resp != AXI_RESP_OKAY) begin
      note_fail($sformatf("DMA: read of %08h answered %0d", a, r.resp));
    end else if (t.word) begin
      word_t value;
      value = r.data[8*a[4:0]+:32];
      if (!allowed.exists(value)) begin
        note_fail($sformatf(
                  "DMA: read of %08h returned %08h, which no store or DMA write put there", a, value
                  ));
      end
      beats_checked++;
    end else begin
      bit en_now;
      bit matched;
      bit ce;
      bit ce_sure;
      int bad_byte;
      int worst;
      logic [255:0] d0;
      logic [255:0] d1;
      m = lanes(t.ax, t.beats_done);
      en_now = smg_dpi_ecc_ctl() & 1;
      matched = 1'b0;
      bad_byte = -1;

      // a beat near a change of EN may see either setting
      for (int k = 0; k < 2 && !matched; k++) begin
        bit en;
        axi_resp_e want;
        en = k == 0 ? en_now : t.ecc_en;
        if (k == 1 && t.ecc_en == en_now && cycle - ecc_en_changed > 8) break;
        if (k == 1 && t.ecc_en == en_now) en = !en_now;
        worst = beat_view(row, m, en, d0, d1, ce, ce_sure);
        want = worst == 2 ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        bad_byte = -1;
        for (int i = 0; i < 32 && bad_byte < 0; i++) begin
          if (m[i] && !unknown.exists(
                  row + i
              ) && r.data[8*i+:8] !== d0[8*i+:8] && r.data[8*i+:8] !== d1[8*i+:8])
            bad_byte = i;
        end
        matched = r.resp == want && bad_byte < 0;
        if (matched) ce_sure &= k == 0 && cycle - ecc_en_changed > 8;
      end
      if (!matched && bad_byte >= 0) begin
        note_fail($sformatf(
                  "DMA: read of byte %08h returned %02h, expected %02h (response %0d)",
                  row + bad_byte,
                  r.data[8*bad_byte+:8],
                  d0[8*bad_byte+:8],
                  r.resp
                  ));
      end else if (!matched) begin
        note_fail($sformatf(
                  "DMA: read of %08h answered %0d, the flipped bits give %0d",
                  a,
                  r.resp,
                  worst == 2 ? AXI_RESP_SLVERR : AXI_RESP_OKAY
                  ));
      end
      if (r.resp == AXI_RESP_SLVERR) ecc_read_errors++;
      smg_dpi_ecc_dma_done(t.ecc_token, int'(t.ecc_ce[t.beats_done]), int'(t.ecc_ue[t.beats_done]),
                           int'(matched && ce), int'(ce_sure), int'(r.resp == AXI_RESP_SLVERR),
                           row);
      beats_checked++;
    end
    if (r.last !== (t.beats_done == int'(t.ax.len))) begin
      note_fail($sformatf(
                "DMA: RLAST %0b on beat %0d of %0d", r.last, t.beats_done, int'(t.ax.len) + 1));
    end
    rd_q[0].beats_done++;
    if (rd_q[0].beats_done > int'(t.ax.len) || r.last) begin
      if (was_reset && t.serial == release_serial && !release_read_seen) begin
        release_read_seen = 1'b1;
        release_read_ok   = !t.expect_err && r.resp == AXI_RESP_OKAY;
      end
      if (!t.word) mark_rows(1'b0, t.ax, -1);
      void'(rd_q.pop_front());
      in_flight--;
      reads_done++;
    end
  endfunction

  function automatic void check_b(axi_b_t b);
    txn_t t;
    if (wr_q.size() == 0) begin
      note_fail($sformatf("DMA: write response id %0d with no write outstanding", b.id));
      return;
    end
    t = wr_q.pop_front();
    forget_beats(t.serial);
    if (b.id != t.ax.id)
      note_fail($sformatf("DMA: write response id %0d, oldest write has id %0d", b.id, t.ax.id));
    if (t.expect_err) begin
      if (b.resp != AXI_RESP_DECERR) begin
        note_fail($sformatf("DMA: write to %08h outside the ranges answered %0d", t.ax.addr, b.resp
                  ));
      end else errors_seen++;
    end else if (t.word) begin
      if (b.resp != AXI_RESP_OKAY)
        note_fail($sformatf("DMA: write to %08h answered %0d", t.ax.addr, b.resp));
    end else begin
      ecc_write_done(t, b.resp);
    end
    if (!t.word) mark_rows(1'b1, t.ax, -1);
    in_flight--;
    writes_done++;
  endfunction

  // A partial word merges into the word as the code returns it; an uncorrectable word is left as it
  // was and the burst answers SLVERR. A write near a change of EN may see either setting.
  function automatic void ecc_write_done(txn_t t, axi_resp_e resp);
    bit en_now;
    bit en;
    bit matched;
    en_now  = smg_dpi_ecc_ctl() & 1;
    matched = 1'b0;
    for (int k = 0; k < 2 && !matched; k++) begin
      bit ue;
      en = k == 0 ? en_now : !en_now;
      if (k == 1 && t.ecc_en == en_now && cycle - ecc_en_changed > 8) break;
      ue = 1'b0;
      for (int b = 0; b <= int'(t.ax.len); b++) begin
        word_t row;
        row = {beat_addr(t.ax, b) [31:5], 5'd0};
        for (int w = 0; w < 8; w++) begin
          word_t data;
          word_t alt;
          word_t stored;
          bit sure;
          if (!partial_word(t.strb[b][4*w+:4])) continue;
          if (word_view(row + 4 * w, en, data, alt, stored, sure) == 2) ue = 1'b1;
        end
      end
      matched = resp == (ue ? AXI_RESP_SLVERR : AXI_RESP_OKAY);
    end
    if (!matched) begin
      note_fail($sformatf("DMA: write to %08h answered %0d", t.ax.addr, resp));
      en = en_now;
    end
    if (resp == AXI_RESP_SLVERR) ecc_write_errors++;

    for (int b = 0; b <= int'(t.ax.len); b++) begin
      word_t row;
      row = {beat_addr(t.ax, b) [31:5], 5'd0};
      for (int w = 0; w < 8; w++) begin
        logic [3:0] s;
        word_t a;
        word_t base;
        word_t alt;
        word_t stored;
        bit sure;
        int cls;
        s = t.strb[b][4*w+:4];
        a = row + 4 * w;
        if (s == '0) continue;
        cls  = 0;
        base = true_word(a);
        alt  = base;
        if (s != 4'hF) cls = word_view(a, en, base, alt, stored, sure);
        if (s != 4'hF && in_dmem(a)) begin
          smg_dpi_ecc_dma_done(t.ecc_token, 0, 0, int'(cls == 1), int'(sure && matched),
                               int'(cls == 2), a);
        end
        if (cls == 2) continue;
        for (int i = 0; i < 4; i++) begin
          sh[a+i] = s[i] ? t.data[b][8*(4*w+i)+:8] : base[8*i+:8];
          if (!s[i] && base[8*i+:8] !== alt[8*i+:8]) unknown[a+i] = 1'b1;
          else if (s[i] && unknown.exists(a + i)) unknown.delete(a + i);
        end
        if (in_dmem(a)) smg_dpi_ecc_written(a);
      end
    end
    smg_dpi_ecc_dma_done(t.ecc_token, t.ecc_nce, t.ecc_nue, 0, 0, 0, 0);
  endfunction

  // the W beats of a burst in address order, behind those queued before
  function automatic void queue_beats(txn_t t);
    foreach (t.data[b]) begin
      wq_data.push_back(t.data[b]);
      wq_strb.push_back(t.strb[b]);
      wq_last.push_back(b == int'(t.ax.len));
      wq_addr.push_back({beat_addr(t.ax, b) [31:5], 5'd0});
      wq_serial.push_back(t.serial);
    end
  endfunction

  function automatic void forget_beats(int serial);
    beat_note_t keep[$];
    foreach (w_open[i]) if (w_open[i].serial != serial) keep.push_back(w_open[i]);
    w_open = keep;
    if (aw_taken.exists(serial)) aw_taken.delete(serial);
  endfunction

  function automatic bit serial_err(int serial);
    foreach (wr_q[i]) if (wr_q[i].serial == serial) return wr_q[i].expect_err;
    if (aw_txn.serial == serial) return aw_txn.expect_err;
    return 1'b0;
  endfunction

  // the probe write presented through a reset: one full row of the window
  function automatic axi_ax_t probe_write_ax();
    axi_ax_t ax;
    ax = '0;
    ax.id = 4'd2;
    ax.addr = win_lo + 32'h100;
    ax.size = 3'd5;
    ax.burst = AXI_BURST_INCR;
    return ax;
  endfunction

  // outstanding writes at a reset may or may not have landed
  function automatic void on_reset();
    if (!in_reset) begin
      reset_beats.delete();
      foreach (w_open[i]) begin
        beat_note_t n;
        n = w_open[i];
        n.expect_err = serial_err(n.serial);
        n.aw_taken = aw_taken.exists(n.serial) ? aw_taken[n.serial] : -1.0;
        reset_beats.push_back(n);
      end
    end
    in_reset = 1'b1;
    w_open.delete();
    aw_taken.delete();
    wq_addr.delete();
    wq_serial.delete();
    foreach (wr_q[k]) begin
      for (word_t r = txn_lo(wr_q[k].ax); r < txn_hi(wr_q[k].ax); r += 32)
      for (int i = 0; i < 32; i++) unknown[r+i] = 1'b1;
    end
    if (req_q.aw_valid) begin
      for (word_t r = txn_lo(aw_txn.ax); r < txn_hi(aw_txn.ax); r += 32)
      for (int i = 0; i < 32; i++) unknown[r+i] = 1'b1;
    end
    rd_q.delete();
    wr_q.delete();
    wq_data.delete();
    wq_strb.delete();
    wq_last.delete();
    rows_rd.delete();
    rows_wr.delete();
    directed_q.delete();
    in_flight = 0;
    open_txn  = 0;
  endfunction

  function automatic bit idle();
    return in_flight == 0 && !req_q.ar_valid && !req_q.aw_valid && wq_data.size() == 0;
  endfunction

  function automatic int outstanding();
    return in_flight;
  endfunction

  // the first access after a reset: a full-row read of the window
  function automatic axi_ax_t release_ax();
    axi_ax_t ax;
    ax = '0;
    ax.id = 4'd3;
    ax.addr = win_lo + 32'h40;
    ax.size = 3'd5;
    ax.burst = AXI_BURST_INCR;
    ax.len = 8'd1;
    return ax;
  endfunction

  initial begin
    req_q = '0;
    stream_next = stream_lo;
    trace = $test$plusargs("dma_trace");
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      on_reset();
      was_reset = 1'b1;
      release_read_seen = 1'b0;
      req_q <= '0;
      if (probe_reset) begin
        ar_txn = make_txn(1'b0, release_ax());
        release_serial = ar_txn.serial;
        mark_rows(1'b0, ar_txn.ax, 1);
        in_flight = 1;
        req_q.ar_valid <= 1'b1;
        req_q.ar <= release_ax();
        req_q.r_ready <= 1'b1;
        req_q.b_ready <= 1'b1;
      end
      if (probe_write) begin
        aw_txn = make_txn(1'b1, probe_write_ax());
        aw_txn.strb[0] = '1;
        mark_rows(1'b1, aw_txn.ax, 1);
        in_flight++;
        w_addr_q   = aw_txn.ax.addr;
        w_serial_q = aw_txn.serial;
        req_q.aw_valid <= 1'b1;
        req_q.aw <= aw_txn.ax;
        req_q.w_valid <= 1'b1;
        req_q.w.data <= aw_txn.data[0];
        req_q.w.strb <= aw_txn.strb[0];
        req_q.w.last <= 1'b1;
        req_q.r_ready <= 1'b1;
        req_q.b_ready <= 1'b1;
      end
    end else begin
      axi_req_t next;
      next = req_q;
      in_reset = 1'b0;

      // handshakes at this edge
      if (trace && req_q.ar_valid && rsp_i.ar_ready) begin
        $display("dma %0d: AR id %0d addr %08h len %0d size %0d burst %0d", cycle, req_q.ar.id,
                 req_q.ar.addr, req_q.ar.len, req_q.ar.size, req_q.ar.burst);
      end
      if (trace && req_q.aw_valid && rsp_i.aw_ready) begin
        $display("dma %0d: AW id %0d addr %08h len %0d size %0d burst %0d", cycle, req_q.aw.id,
                 req_q.aw.addr, req_q.aw.len, req_q.aw.size, req_q.aw.burst);
      end
      if (trace && rsp_i.r_valid && req_q.r_ready) begin
        $display("dma %0d: R id %0d resp %0d last %0b", cycle, rsp_i.r.id, rsp_i.r.resp,
                 rsp_i.r.last);
      end
      if (trace && rsp_i.b_valid && req_q.b_ready)
        $display("dma %0d: B id %0d resp %0d", cycle, rsp_i.b.id, rsp_i.b.resp);
      if (req_q.ar_valid && rsp_i.ar_ready) begin
        ecc_issue(ar_txn, 1'b0);
        rd_q.push_back(ar_txn);
        next.ar_valid = 1'b0;
      end
      if (req_q.aw_valid && rsp_i.aw_ready) begin
        ecc_issue(aw_txn, 1'b1);
        aw_taken[aw_txn.serial] = $realtime;
        wr_q.push_back(aw_txn);
        next.aw_valid = 1'b0;
      end

      // transactions accepted and not yet finished, reads and writes together
      repeat (int'(req_q.ar_valid && rsp_i.ar_ready) + int'(req_q.aw_valid && rsp_i.aw_ready)) begin
        accept_cycles.push_back(cycle);
        open_txn++;
      end
      repeat (int'(rsp_i.r_valid && req_q.r_ready && rsp_i.r.last) + int'(rsp_i.b_valid && req_q.b_ready)) begin
        done_cycles.push_back(cycle);
        open_txn--;
      end
      if (open_txn > max_open) max_open = open_txn;
      if (open_txn > DMA_OUTSTANDING)
        note_fail($sformatf("DMA slave: %0d transactions accepted and unfinished", open_txn));
      if (rsp_i.r_valid && req_q.r_ready) r_beats++;
      if (rsp_i.r_valid && req_q.r_ready && take_r > 0) take_r--;
      if (rsp_i.b_valid && req_q.b_ready && take_b > 0) take_b--;
      if (req_q.w_valid && rsp_i.w_ready) begin
        beat_note_t taken;
        taken = '{w_serial_q, 1'b0, w_addr_q, req_q.w.data, req_q.w.strb, $realtime, -1.0};
        w_open.push_back(taken);
        w_beats++;
        next.w_valid = 1'b0;
        w_stall = 0;
      end else if (req_q.w_valid) begin
        w_stall++;
        if (w_stall > max_w_stall) max_w_stall = w_stall;
      end
      if (req_q.ar_valid && !rsp_i.ar_ready) begin
        ar_stall++;
        if (ar_stall > max_ar_stall) max_ar_stall = ar_stall;
      end else ar_stall = 0;
      if (rsp_i.r_valid && req_q.r_ready) check_r(rsp_i.r);
      if (rsp_i.b_valid && req_q.b_ready) check_b(rsp_i.b);

      // first access after a reset
      if (read_at_release && was_reset && !next.ar_valid && in_flight == 0 && !release_read_seen) begin
        ar_txn = make_txn(1'b0, release_ax());
        release_serial = ar_txn.serial;
        next.ar_valid = 1'b1;
        next.ar = ar_txn.ax;
        mark_rows(1'b0, ar_txn.ax, 1);
        in_flight++;
      end

      // directed transactions, in the order queued
      if (directed_q.size() != 0 && (directed_q[0].write ? !next.aw_valid : !next.ar_valid)) begin
        txn_t t;
        t = directed_q.pop_front();
        mark_rows(t.write, t.ax, 1);
        in_flight++;
        if (t.write) begin
          aw_txn = t;
          next.aw_valid = 1'b1;
          next.aw = t.ax;
          queue_beats(t);
        end else begin
          ar_txn = t;
          next.ar_valid = 1'b1;
          next.ar = t.ax;
        end
      end

      // new transactions
      case (mode)
        DMA_RANDOM: begin
          if (in_flight < max_outstanding && $urandom_range(99) < issue_pct) begin
            bit write;
            axi_ax_t ax;
            write = 1'($urandom_range(1));
            ax = random_ax(write);
            if (!conflicts(write, ax)) begin
              if (write && !next.aw_valid) begin
                aw_txn = make_txn(1'b1, ax);
                next.aw_valid = 1'b1;
                next.aw = ax;
                queue_beats(aw_txn);
                mark_rows(1'b1, ax, 1);
                in_flight++;
              end else if (!write && !next.ar_valid) begin
                ar_txn = make_txn(1'b0, ax);
                next.ar_valid = 1'b1;
                next.ar = ax;
                mark_rows(1'b0, ax, 1);
                in_flight++;
              end
            end
          end
        end
        DMA_STREAM: begin
          if (stream_read && in_flight < max_outstanding && !next.ar_valid) begin
            axi_ax_t ax;
            ax = '0;
            ax.id = 4'd6;
            ax.addr = stream_next;
            ax.size = 3'd5;
            ax.burst = AXI_BURST_INCR;
            ax.len = 8'd15;
            stream_next = stream_next + 512 >= stream_hi ? stream_lo : stream_next + 512;
            ar_txn = make_txn(1'b0, ax);
            next.ar_valid = 1'b1;
            next.ar = ax;
            mark_rows(1'b0, ax, 1);
            in_flight++;
          end else if (!stream_read && in_flight < max_outstanding && !next.aw_valid) begin
            axi_ax_t ax;
            ax = '0;
            ax.id = 4'd5;
            ax.addr = stream_next;
            ax.size = 3'd5;
            ax.burst = AXI_BURST_INCR;
            ax.len = 8'd15;
            stream_next = stream_next + 512 >= stream_hi ? stream_lo : stream_next + 512;
            aw_txn = make_txn(1'b1, ax);
            for (int b = 0; b < 16; b++) aw_txn.strb[b] = '1;
            next.aw_valid = 1'b1;
            next.aw = ax;
            queue_beats(aw_txn);
            mark_rows(1'b1, ax, 1);
            in_flight++;
          end
        end
        DMA_SWEEP: begin
          if (in_flight < max_outstanding && !next.ar_valid && sweep_next < sweep_hi) begin
            axi_ax_t ax;
            ax = '0;
            ax.id = 4'd7;
            ax.addr = sweep_next;
            ax.size = 3'd5;
            ax.burst = AXI_BURST_INCR;
            ax.len = 8'd15;
            sweep_next += 512;
            if (!conflicts(1'b0, ax)) begin
              ar_txn = make_txn(1'b0, ax);
              next.ar_valid = 1'b1;
              next.ar = ax;
              mark_rows(1'b0, ax, 1);
              in_flight++;
            end else sweep_next -= 512;
          end
        end
        DMA_WORD: begin
          // alternate writes and reads of one word, several outstanding
          if (in_flight < max_outstanding) begin
            axi_ax_t ax;
            ax = '0;
            ax.id = 4'd9;
            ax.addr = word_addr;
            ax.size = 3'd2;
            ax.burst = AXI_BURST_INCR;
            if (word_seq % 2 == 0 && !next.aw_valid) begin
              word_t value;
              value = 32'hDA00_0000 + word_t'(word_seq);
              allowed[value] = 1'b1;
              aw_txn = make_txn(1'b1, ax);
              aw_txn.word = 1'b1;
              aw_txn.data[0] = '0;
              aw_txn.data[0][8*word_addr[4:0]+:32] = value;
              aw_txn.strb[0] = 32'hF << word_addr[4:0];
              next.aw_valid = 1'b1;
              next.aw = ax;
              queue_beats(aw_txn);
              in_flight++;
              word_seq++;
            end else if (word_seq % 2 == 1 && !next.ar_valid) begin
              ar_txn = make_txn(1'b0, ax);
              ar_txn.word = 1'b1;
              next.ar_valid = 1'b1;
              next.ar = ax;
              in_flight++;
              word_seq++;
            end
          end
        end
        default: ;
      endcase

      // write data in address order
      if (!next.w_valid && wq_data.size() != 0 &&
          (mode == DMA_STREAM || mode == DMA_WORD || $urandom_range(
              99
          ) >= w_gap_pct)) begin
        next.w_valid = 1'b1;
        next.w.data  = wq_data.pop_front();
        next.w.strb  = wq_strb.pop_front();
        next.w.last  = wq_last.pop_front();
        w_addr_q     = wq_addr.pop_front();
        w_serial_q   = wq_serial.pop_front();
      end

      next.r_ready = mode == DMA_STREAM || mode == DMA_WORD || $urandom_range(99) < ready_pct;
      next.b_ready = mode == DMA_STREAM || mode == DMA_WORD || $urandom_range(99) < ready_pct;
      if (hold_responses) begin
        next.r_ready = take_r > 0;
        next.b_ready = take_b > 0;
      end
      req_q <= next;
    end
  end

  // nothing answers while the slave is in reset; the first edge of the run is skipped because a
  // flip-flop behind an internal reset net that starts low sees no falling edge in simulation
  always @(posedge clk_i) begin
    if (!rst_ni && cycle > 0 && (rsp_i.ar_ready || rsp_i.aw_ready || rsp_i.w_ready || rsp_i.r_valid || rsp_i.b_valid)) begin
      note_fail($sformatf(
                "DMA slave: AR/AW/W ready %0b%0b%0b, R/B valid %0b%0b while rst_ni is low",
                rsp_i.ar_ready,
                rsp_i.aw_ready,
                rsp_i.w_ready,
                rsp_i.r_valid,
                rsp_i.b_valid
                ));
    end
  end

  // lost transactions
  always @(posedge clk_i) begin
    if (rst_ni && rd_q.size() != 0 && cycle - rd_q[0].start > 4000) begin
      note_fail($sformatf("DMA: read of %08h unanswered after 4000 cycles", rd_q[0].ax.addr));
      rd_q[0].start = cycle;
    end
    if (rst_ni && wr_q.size() != 0 && cycle - wr_q[0].start > 4000) begin
      note_fail($sformatf("DMA: write to %08h unanswered after 4000 cycles", wr_q[0].ax.addr));
      wr_q[0].start = cycle;
    end
  end

  // reads back every row of the windows that random traffic used
  task automatic sweep();
    mode = DMA_SWEEP;
    sweep_next = win_lo;
    sweep_hi = win_hi;
    while (!(sweep_next >= sweep_hi && idle())) @(posedge clk_i);
    if (tcm_on) begin
      sweep_next = DMA_TCM_LO;
      sweep_hi   = DMA_TCM_HI;
      while (!(sweep_next >= sweep_hi && idle())) @(posedge clk_i);
    end
    mode = DMA_OFF;
  endtask

  task automatic drain();
    mode = DMA_OFF;
    while (!idle()) @(posedge clk_i);
  endtask

  // a single-beat transaction of full strobes, presented after those queued before it
  function automatic void queue_directed(bit write, word_t addr);
    axi_ax_t ax;
    txn_t t;
    ax = '0;
    ax.id = write ? 4'd10 : 4'd11;
    ax.addr = addr;
    ax.size = 3'd5;
    ax.burst = AXI_BURST_INCR;
    t = make_txn(write, ax);
    if (write) t.strb[0] = '1;
    directed_q.push_back(t);
  endfunction

  // a burst of len + 1 beats of 32 bytes, a write with the same strobes on every beat
  function automatic void queue_burst(bit write, word_t addr, int len, logic [31:0] strb);
    axi_ax_t ax;
    txn_t t;
    ax = '0;
    ax.id = write ? 4'd12 : 4'd13;
    ax.addr = addr;
    ax.size = 3'd5;
    ax.burst = AXI_BURST_INCR;
    ax.len = 8'(len);
    t = make_txn(write, ax);
    if (write) foreach (t.strb[b]) t.strb[b] = strb & lanes(ax, b);
    directed_q.push_back(t);
  endfunction

  // Beats a cycle of a long stream of 16-beat bursts with R_READY and B_READY held high, counted
  // at the AXI handshakes over a window that opens once the stream runs and closes before it ends.
  task automatic stream_rate(bit read, int skip, int window, output real rate);
    longint start;
    stream_read = read;
    stream_next = stream_lo;
    mode = DMA_STREAM;
    repeat (skip) @(posedge clk_i);
    start = read ? r_beats : w_beats;
    repeat (window) @(posedge clk_i);
    rate = real'((read ? r_beats : w_beats) - start) / real'(window);
    drain();
    stream_read = 1'b0;
  endtask

  // With R_READY and B_READY low, eight transactions are accepted, a ninth waits until one
  // response is taken and goes in the next cycle, and a tenth likewise after another.
  task automatic limit_check(word_t write_base, word_t read_base);
    int waited;
    hold_responses = 1'b1;
    accept_cycles.delete();
    done_cycles.delete();
    for (int i = 0; i < 4; i++) begin
      queue_directed(1'b1, write_base + 32'h40 * i);
      queue_directed(1'b0, read_base + 32'h40 * i);
    end
    queue_directed(1'b0, read_base + 32'h100);
    queue_directed(1'b1, write_base + 32'h100);
    waited = 0;
    while (accept_cycles.size() < DMA_OUTSTANDING && waited < 200) begin
      @(posedge clk_i);
      waited++;
    end
    repeat (100) @(posedge clk_i);
    check(accept_cycles.size() == DMA_OUTSTANDING && open_txn == DMA_OUTSTANDING, $sformatf(
          "eight transactions accepted with no response taken (%0d accepted, %0d open)",
          accept_cycles.size(),
          open_txn
          ));
    check(
        req_q.ar_valid && req_q.aw_valid && !rsp_i.ar_ready && !rsp_i.aw_ready &&
              rsp_i.b_valid && rsp_i.r_valid,
        "a ninth and a tenth address wait while responses are held");

    // one write response taken: one address may go
    take_b = 1;
    waited = 0;
    while (accept_cycles.size() < DMA_OUTSTANDING + 1 && waited < 100) begin
      @(posedge clk_i);
      waited++;
    end
    check(
        accept_cycles.size() == DMA_OUTSTANDING + 1 && done_cycles.size() == 1 &&
              accept_cycles[DMA_OUTSTANDING] == done_cycles[0] + 1,
        $sformatf(
        "a ninth address accepted in the cycle after a write completed (%0d accepted, %0d done)",
        accept_cycles.size(),
        done_cycles.size()
        ));
    repeat (50) @(posedge clk_i);
    check(accept_cycles.size() == DMA_OUTSTANDING + 1 && (req_q.aw_valid || req_q.ar_valid),
          "the tenth address waits again at eight open");

    // one read response taken: the other address may go
    take_r = 1;
    waited = 0;
    while (accept_cycles.size() < DMA_OUTSTANDING + 2 && waited < 100) begin
      @(posedge clk_i);
      waited++;
    end
    check(
        accept_cycles.size() == DMA_OUTSTANDING + 2 && done_cycles.size() == 2 &&
              accept_cycles[DMA_OUTSTANDING+1] == done_cycles[1] + 1,
        $sformatf(
        "the tenth address accepted in the cycle after a read completed (%0d accepted, %0d done)",
        accept_cycles.size(),
        done_cycles.size()
        ));
    $display(
        "%s: %0d accepted with responses held, the ninth %0d cycles after the first completion, the tenth %0d cycles after the second, at most %0d open",
        test_name, DMA_OUTSTANDING, accept_cycles[DMA_OUTSTANDING] - done_cycles[0],
        accept_cycles[DMA_OUTSTANDING+1] - done_cycles[1], max_open);
    hold_responses = 1'b0;
    drain();
  endtask

  // directed cases, run while the core loads from another bank
  localparam int StreamSkip = 200;
  localparam int StreamWindow = 2000;

  task automatic stream_case();
    real write_rate;
    real read_rate;
    wait (mark == 1);
    stream_lo = DMA_WIN_LO;
    stream_hi = DMA_WIN_HI;
    stream_rate(1'b0, StreamSkip, StreamWindow, write_rate);
    stream_rate(1'b1, StreamSkip, StreamWindow, read_rate);
    $display("%s: DMA streams %0.3f write beats and %0.3f read beats a cycle over %0d cycles",
             test_name, write_rate, read_rate, StreamWindow);
    check(write_rate == 1.0, "a long DMA write stream moves one beat a cycle");
    check(read_rate == 1.0, "a long DMA read stream moves one beat a cycle");
    check(mark == 1, "the core ran its loads through both streams");
  endtask

  task automatic limit_case();
    wait (mark == 1);
    limit_check(DMA_WIN_LO + 32'h1000, DMA_WIN_LO + 32'h8000);
    check(mark == 1, "the core ran its loads through the limit check");
  endtask

endmodule
