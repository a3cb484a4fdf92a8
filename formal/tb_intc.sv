module tb_intc;
  import smg_pkg::*;
  import smg_sys_pkg::*;

  localparam int unsigned CYCLES = 100000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic [IRQ_NUM-1:0] irq_i;
  logic sr_we_i, halted_i, irq_req_o, irq_ack_i;
  sysreg_idx_t sr_idx_i;
  word_t sr_wdata_i, sr_rdata_o;
  status_t status_i;
  logic [IRQ_SRC_W-1:0] irq_src_o, irq_ack_src_i;
  logic [IRQ_PRIO_W-1:0] irq_prio_o;

  always #5 clk_i = ~clk_i;

  smg_intc u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .irq_i        (irq_i),
      .sr_we_i      (sr_we_i),
      .sr_idx_i     (sr_idx_i),
      .sr_wdata_i   (sr_wdata_i),
      .sr_rdata_o   (sr_rdata_o),
      .status_i     (status_i),
      .halted_i     (halted_i),
      .irq_req_o    (irq_req_o),
      .irq_src_o    (irq_src_o),
      .irq_prio_o   (irq_prio_o),
      .irq_ack_i    (irq_ack_i),
      .irq_ack_src_i(irq_ack_src_i)
  );

  // controller registers, and now and then any other index
  function automatic sysreg_idx_t random_reg();
    case ($urandom_range(
        5
    ))
      0: return SR_IEN0 + sysreg_idx_t'($urandom_range(1));
      1: return SR_IMODE0 + sysreg_idx_t'($urandom_range(1));
      2, 3: return SR_IPEND0 + sysreg_idx_t'($urandom_range(1));
      4: return SR_IPRIO0 + sysreg_idx_t'($urandom_range(7));
      default: return sysreg_idx_t'($urandom_range(255));
    endcase
  endfunction

  int requests, acks, edge_reads;

  initial begin
    irq_i = '0;
    sr_we_i = 1'b0;
    sr_idx_i = '0;
    sr_wdata_i = '0;
    status_i = '0;
    halted_i = 1'b0;
    irq_ack_i = 1'b0;
    irq_ack_src_i = '0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk_i);
      rst_ni = !(cycle % 7001 == 7000);
      if (rst_ni && irq_req_o) requests++;
      if (rst_ni && irq_ack_i) acks++;
      if (rst_ni && u_dut.u_props.model_kept_q != '0) edge_reads++;

      for (int s = 0; s < IRQ_NUM; s++) begin
        if ($urandom_range(15) == 0) irq_i[s] = !irq_i[s];
      end

      // mostly enabled, edge and level sources mixed
      sr_we_i = ($urandom_range(9) == 0) || cycle < 20;
      sr_idx_i = (cycle < 20) ? SR_IEN0 + sysreg_idx_t'(cycle % 16) : random_reg();
      sr_wdata_i = $urandom;
      if (sr_idx_i == SR_IEN0 || sr_idx_i == SR_IEN1) sr_wdata_i |= $urandom;
      if (sr_we_i && (sr_idx_i == SR_IPEND0 || sr_idx_i == SR_IPEND1)) sr_wdata_i &= $urandom;

      status_i.ie = ($urandom_range(7) != 0);
      status_i.exc = ($urandom_range(15) == 0);
      status_i.act = ($urandom_range(1) == 0) ? 8'd0 : 8'(1 << $urandom_range(7));
      halted_i = ($urandom_range(31) == 0);

      // the core takes about half of the requests, and sometimes clears another source
      irq_ack_i = 1'b0;
      if (irq_req_o && $urandom_range(1) == 0) begin
        irq_ack_i = 1'b1;
        irq_ack_src_i = irq_src_o;
      end else if ($urandom_range(31) == 0) begin
        irq_ack_i = 1'b1;
        irq_ack_src_i = IRQ_SRC_W'($urandom_range(IRQ_NUM - 1));
      end
    end
    if (requests == 0 || acks == 0 || edge_reads == 0)
      $error(
          "stimulus too weak: %0d requests, %0d acknowledges, %0d edge cycles",
          requests,
          acks,
          edge_reads
      );
    $display("tb_intc: %0d cycles, %0d request cycles, %0d acknowledges", CYCLES, requests, acks);
    $finish;
  end

endmodule
