module smg_tb_irq
  import smg_pkg::*;
  import smg_tb_pkg::*;
#(
    parameter realtime Period = 2.778ns
) (
    input  logic               clk_i,
    input  logic               idle_i,
    output logic [IRQ_NUM-1:0] irq_o
);

  // random traffic, set by the test
  bit random_on = 1'b0;
  int gap_min = 50;
  int gap_max = 600;
  int idle_kick = 40;

  logic [IRQ_NUM-1:0] level = '0;
  realtime change_time = 0;
  int change_src = 0;
  longint pulses = 0;

  assign irq_o = level;

  // Inputs are asynchronous: every change lands at a random point of the clock period, never on
  // the edge itself, where the synchronizer and its check would race for the new value.
  task automatic drive(int src, logic value);
    #($urandom_range(int'(Period / 1ps) - 1, 1) * 1ps);
    level[src] = value;
    if (value) begin
      change_time = $realtime;
      change_src  = src;
    end
  endtask

  task automatic pulse(int src, int cycles);
    drive(src, 1'b1);
    repeat (cycles) @(posedge clk_i);
    drive(src, 1'b0);
    pulses++;
  endtask

  task automatic clear_all();
    level = '0;
  endtask

  // random edges, and one whenever the core has waited in IDLE for a while
  initial begin
    forever begin
      int gap;
      int waited;
      gap = $urandom_range(gap_max, gap_min);
      waited = 0;
      while (gap > 0) begin
        @(posedge clk_i);
        gap--;
        waited = idle_i ? waited + 1 : 0;
        if (waited > idle_kick) gap = 0;
      end
      if (random_on) pulse($urandom_range(IRQ_NUM - 1), $urandom_range(6, 2));
    end
  end

endmodule
