module smg_tb_cases_hfp
  import smg_pkg::*;
  import smg_tb_pkg::*;
(
    input logic clk_i
);

  import "DPI-C" function int smg_hfp_check_count();
  import "DPI-C" function int unsigned smg_hfp_check_want(input int index);
  import "DPI-C" function int unsigned smg_hfp_check_mask(input int index);
  import "DPI-C" function string smg_hfp_check_what(input int index);

  // addresses and marks shared with the C cases and kernels
  localparam word_t OutAddr = 32'h0000_6000;
  localparam word_t CaseDone = 32'h0000_4846;
  localparam word_t InfoAddr = 32'h0000_0800;
  localparam word_t KernelDone = 32'h0000_4B1D;
  localparam int InfoMeasured = 9;
  localparam int KindFp16 = 1;
  localparam int KindBf16 = 2;

  localparam int CaseCycles = 200000;

  function automatic word_t info(int index);
    return dmem_expected_word(InfoAddr + 4 * index);
  endfunction

  // the mark, or the end of the program or of the lockstep without it
  task automatic wait_for(word_t value, output bit ok);
    ok = 1'b0;
    for (int i = 0; i < CaseCycles && !ok && !stop_request && smg_dpi_done() == 0; i++) begin
      @(posedge clk_i);
      ok = mark == value;
    end
    ok = ok || mark == value;
    check(ok || stop_request, $sformatf(
          "%s reaches its end mark %0h (mark is %0h)", test_name, value, mark));
  endtask

  // each measured word against the value the case gives for it
  task automatic run_checks();
    int n;
    int bad;
    bit ok;
    wait_for(CaseDone, ok);
    if (!ok) return;
    n = smg_hfp_check_count();
    check(n > 0, $sformatf("the case lists %0d checks", n));
    bad = 0;
    for (int i = 0; i < n; i++) begin
      word_t seen;
      word_t want;
      word_t mask;
      seen = dmem_expected_word(OutAddr + 4 * i);
      want = smg_hfp_check_want(i);
      mask = smg_hfp_check_mask(i);
      check((seen & mask) == (want & mask), $sformatf(
            "check %0d, %s: %08h, expected %08h (mask %08h)",
            i,
            smg_hfp_check_what(
                i
            ),
            seen,
            want,
            mask
            ));
      if ((seen & mask) != (want & mask)) bad++;
    end
    $display("%s: %0d of %0d checks of the outcome hold", test_name, n - bad, n);
  endtask

  function automatic word_t half_at(word_t base, int index);
    word_t a;
    a = base + 2 * index;
    return (dmem_expected_word({a[31:2], 2'b00}) >> (8 * a[1:0])) & 32'hFFFF;
  endfunction

  // inputs and outputs as the core left them, for the NumPy check
  task automatic dump_fir(int kind);
    string path;
    int fd;
    int taps;
    int samples;
    if (!$value$plusargs("fir_dump=%s", path)) return;
    taps = int'(info(1));
    samples = int'(info(2));
    fd = $fopen(path, "w");
    check(fd != 0, $sformatf("%s opens", path));
    if (fd == 0) return;
    $fdisplay(fd, "# written by the testbench from the core's committed stores");
    $fdisplay(fd, "%s %0d %0d", kind == KindFp16 ? "fp16" : "bf16", taps, samples);
    for (int t = 0; t < taps; t++) $fdisplay(fd, "h %08h", half_at(info(4), 2 * t));
    for (int i = 0; i < samples + taps - 1; i++) $fdisplay(fd, "x %08h", half_at(info(3), i));
    for (int i = 0; i < samples; i++) begin
      if (kind == KindFp16) $fdisplay(fd, "y %08h", half_at(info(5), i));
      else $fdisplay(fd, "y %08h", dmem_expected_word((i % 2 ? info(6) : info(5)) + 4 * (i / 2)));
    end
    $fclose(fd);
  endtask

  // the rate from the core's own counters, read by the program around the kernel
  task automatic run_kernel();
    int kind;
    word_t cycles;
    word_t hfma;
    word_t fma;
    bit ok;
    wait_for(KernelDone, ok);
    if (!ok) return;
    kind = int'(info(0));
    cycles = info(InfoMeasured);
    hfma = info(InfoMeasured + 1);
    fma = info(InfoMeasured + 2);
    check(kind == KindFp16 || kind == KindBf16, $sformatf("kernel kind %0d", kind));
    check(cycles > 0 && cycles < 32'd1_000_000, $sformatf("CYCLE_LO advanced by %0d", cycles));
    check(hfma == info(7), $sformatf(
          "HFMA_OPS counted %0d half-lane FMAs, the kernel commits %0d", hfma, info(7)));
    check(fma == info(8), $sformatf("FMA_OPS counted %0d FMAs, the kernel commits %0d", fma, info(8)
          ));
    if (kind == KindFp16) begin
      $display(
          "%s: %0d cycles, HFMA_OPS %0d, %0.2f half-lane FMAs a cycle (%0.1f%% of 16); no target is set",
          test_name, cycles, hfma, real'(hfma) / real'(cycles),
          100.0 * real'(hfma) / (16.0 * real'(cycles)));
    end else begin
      $display("%s: %0d cycles, FMA_OPS %0d, %0.2f FMAs a cycle (%0.1f%% of 8); no target is set",
               test_name, cycles, fma, real'(fma) / real'(cycles),
               100.0 * real'(fma) / (8.0 * real'(cycles)));
    end
    dump_fir(kind);
  endtask

  initial begin
    string name;
    if (!$value$plusargs("test=%s", name)) name = "";
    if (name inside {"case_hfp_fp_exc", "case_hfp_mixed", "case_hfp_fcmp", "case_hfp_bcast",
                     "case_hfp_illegal"})
      run_checks();
    if (name inside {"case_fir_fp16", "case_fir_bf16"}) run_kernel();
  end

endmodule

// The cases run beside tb_top's own sequence, which loads the program and ends the run.
bind tb_top smg_tb_cases_hfp u_cases_hfp (.clk_i(clk));
