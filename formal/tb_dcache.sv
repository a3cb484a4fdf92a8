module tb_dcache;
  import smg_pkg::*;
  import smg_mem_pkg::*;

  localparam int unsigned SETS = 4;
  localparam int unsigned CYCLES = 100000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic [1:0] look_req_i, look_gnt_o, reread_ports_i, touch_i, touch_way_i;
  logic [1:0] e3_cached_i, fill_other_i;
  word_t [1:0] look_addr_i, touch_addr_i;
  logic e3_first_i, e4_load_i, reread_i, reread_valid_o, fill_i;
  logic update_i, update_ok_i, update_way_i, inv_i;
  row_data_t [1:0] e3_row_o;
  dc_look_t  [1:0] e4_look_o;
  dc_look_t  [1:0] reread_look_o;
  row_data_t [1:0] reread_row_o;
  row_data_t fill_data_i, update_data_i;
  word_t [1:0] reread_addr_i;
  word_t fill_addr_i, update_addr_i;
  wmask_t update_mask_i;

  always #5 clk_i = ~clk_i;

  smg_dcache #(
      .SETS(SETS)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .look_req_i    (look_req_i),
      .look_addr_i   (look_addr_i),
      .look_gnt_o    (look_gnt_o),
      .e3_first_i    (e3_first_i),
      .e4_load_i     (e4_load_i),
      .e3_cached_i   (e3_cached_i),
      .e3_row_o      (e3_row_o),
      .e4_look_o     (e4_look_o),
      .reread_i      (reread_i),
      .reread_addr_i (reread_addr_i),
      .reread_ports_i(reread_ports_i),
      .reread_valid_o(reread_valid_o),
      .reread_look_o (reread_look_o),
      .reread_row_o  (reread_row_o),
      .fill_i        (fill_i),
      .fill_addr_i   (fill_addr_i),
      .fill_data_i   (fill_data_i),
      .fill_other_i  (fill_other_i),
      .update_i      (update_i),
      .update_ok_i   (update_ok_i),
      .update_addr_i (update_addr_i),
      .update_way_i  (update_way_i),
      .update_mask_i (update_mask_i),
      .update_data_i (update_data_i),
      .touch_i       (touch_i),
      .touch_addr_i  (touch_addr_i),
      .touch_way_i   (touch_way_i),
      .inv_i         (inv_i)
  );

  // lines of eight tags in every set, so that lookups miss and sets evict
  function automatic word_t random_addr();
    return {
      23'h40_0000 | 23'($urandom_range(7)), 2'($urandom_range(SETS - 1)), 3'($urandom), 2'b00
    };
  endfunction

  function automatic row_data_t random_row();
    row_data_t row;
    for (int w = 0; w < ROW_WORDS; w++) row[w*XLEN+:XLEN] = $urandom;
    return row;
  endfunction

  // Active and frozen phases as the pipeline makes them: lookups and stage moves while active,
  // and in a freeze, after its first cycle, the second reads, fills and updates of the line in
  // E4. A port's line in E4 is read from the property module.
  int unsigned freeze_left, fills, rereads, stale_fills, two_line_rereads;
  bit fill_due, wrote;
  bit frozen, first_frozen;

  initial begin
    look_req_i = '0;
    look_addr_i = '0;
    e3_first_i = 1'b0;
    e4_load_i = 1'b0;
    e3_cached_i = '0;
    reread_i = 1'b0;
    reread_addr_i = '0;
    reread_ports_i = '0;
    fill_i = 1'b0;
    fill_addr_i = '0;
    fill_data_i = '0;
    fill_other_i = '0;
    update_i = 1'b0;
    update_ok_i = 1'b0;
    update_way_i = 1'b0;
    update_addr_i = '0;
    update_mask_i = '0;
    update_data_i = '0;
    touch_i = '0;
    touch_addr_i = '0;
    touch_way_i = '0;
    inv_i = 1'b0;
    frozen = 1'b0;
    freeze_left = 0;
    fill_due = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk_i);
      rst_ni = !(cycle % 7919 == 7918);
      look_req_i = '0;
      e3_first_i = 1'b0;
      e4_load_i = 1'b0;
      e3_cached_i = ($urandom_range(3) == 0) ? 2'($urandom) : '0;
      reread_i = 1'b0;
      reread_ports_i = '0;
      wrote = fill_i || update_i || inv_i || touch_i != '0;
      fill_i = 1'b0;
      fill_other_i = '0;
      update_i = 1'b0;
      touch_i = '0;
      inv_i = 1'b0;
      first_frozen = 1'b0;
      if (!frozen && $urandom_range(2) == 0) begin
        frozen = 1'b1;
        first_frozen = 1'b1;
        freeze_left = $urandom_range(1, 12);
      end else if (frozen && freeze_left == 0 && !u_dut.rd_again_q) begin
        frozen = 1'b0;
      end
      if (!frozen || first_frozen) begin
        // lines mostly flow one stage a cycle
        e3_first_i = ($urandom_range(3) != 0) && !first_frozen;
        e4_load_i  = ($urandom_range(3) != 0) && !first_frozen;
        if (!first_frozen) begin
          for (int p = 0; p < 2; p++) begin
            look_req_i[p]  = $urandom_range(1);
            look_addr_i[p] = random_addr();
          end
          touch_i = 2'($urandom);
          for (int p = 0; p < 2; p++) begin
            touch_addr_i[p] = random_addr();
            touch_way_i[p]  = $urandom_range(1);
          end
        end
      end else begin
        if (freeze_left > 0) freeze_left--;
        if (u_dut.look_rd_q || u_dut.rd_port_q != '0 || u_dut.rd_again_q) begin
          // the first frozen cycles still carry lookups
        end else begin
          case ($urandom_range(
              9
          ))
            0, 1, 2, 3: begin
              // a refill names its line a cycle ahead of its beat
              automatic int p = $urandom_range(1);
              if (!u_dut.u_props.e4_def_q[p] || e4_look_o[p].hit || e4_look_o[p].stale) p = !p;
              if (fill_due && !wrote && fill_addr_i == {u_dut.u_props.e4_line_q[p], 5'd0} &&
                  u_dut.u_props.e4_def_q[p] && !e4_look_o[p].hit && !e4_look_o[p].stale) begin
                fill_i = 1'b1;
                fill_data_i = random_row();
                // the other port may be named when its line is another
                fill_other_i[!p] = u_dut.u_props.e4_line_q[!p] != u_dut.u_props.e4_line_q[p] &&
                    $urandom_range(1);
                fill_due = 1'b0;
                fills++;
              end else if (u_dut.u_props.e4_def_q[p] && !e4_look_o[p].hit && !e4_look_o[p].stale) begin
                fill_addr_i = {u_dut.u_props.e4_line_q[p], 5'd0};
                fill_due = 1'b1;
              end else if (u_dut.u_props.e4_def_q[p] && !e4_look_o[p].hit) begin
                stale_fills++;
              end
            end
            4, 5: begin
              // Each lane reads its own port's line. Lane 0 gives the set, so both ports are
              // named only when their lines share it.
              for (int q = 0; q < 2; q++) begin
                reread_addr_i[q] = {u_dut.u_props.e4_line_q[q], 3'($urandom), 2'b00};
              end
              reread_ports_i = 2'($urandom_range(1, 3)) & u_dut.u_props.e4_def_q;
              if (reread_ports_i == 2'b11 && reread_addr_i[0][5+:2] != reread_addr_i[1][5+:2]) begin
                reread_ports_i[$urandom_range(1)] = 1'b0;
              end
              if (reread_ports_i == 2'b10) reread_addr_i[0] = reread_addr_i[1];
              if (!reread_ports_i[1]) reread_addr_i[1] = reread_addr_i[0];
              reread_i = reread_ports_i != '0;
              if (reread_i) rereads++;
              if (reread_ports_i == 2'b11 &&
                  u_dut.u_props.e4_line_q[0] != u_dut.u_props.e4_line_q[1]) begin
                two_line_rereads++;
              end
            end
            6: begin
              update_i = 1'b1;
              update_ok_i = $urandom_range(4) != 0;
              update_addr_i = random_addr();
              update_way_i = $urandom_range(1);
              update_mask_i = wmask_t'($urandom);
              update_data_i = random_row();
            end
            7: inv_i = $urandom_range(3) == 0;
            default: ;
          endcase
        end
      end
    end
    if (fills < 2000 || rereads < 2000 || stale_fills < 1000 || two_line_rereads < 200) begin
      $fatal(1, "too little stimulus");
    end
    $display(
        "tb_dcache: %0d cycles, %0d fills, %0d second reads, %0d of two lines, %0d fills refused on stale records",
        CYCLES, fills, rereads, two_line_rereads, stale_fills);
    $finish;
  end

endmodule
