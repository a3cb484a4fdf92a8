`include "smg_assert.svh"

module smg_lsu_port
  import smg_pkg::*;
  import smg_mem_pkg::*;
#(
    parameter logic        PORT      = 1'b0,
    parameter word_t       DMEM_ADDR = smg_pkg::DMEM_BASE,
    parameter word_t       PTCM_ADDR = smg_pkg::PTCM_BASE,
    parameter int unsigned DMEM_ROWS = smg_pkg::HB_ROWS
) (
    input  mem_dec_t                     mem_i,
    input  word_t                        addr_i,
    input  vec_t                         st_x_i,
    input  vec_t                         st_y_i,
    input  vec_t                         st_ag_i,
    input  logic      [WP_NUM-1:0][31:0] wp_lo_i,
    input  logic      [WP_NUM-1:0][31:0] wp_hi_i,
    input  logic      [WP_NUM-1:0]       wp_en_i,
    input  logic      [WP_NUM-1:0]       wp_on_load_i,
    input  logic      [WP_NUM-1:0]       wp_on_store_i,
    input  logic      [WP_NUM-1:0]       wp_fault_i,
    output mem_acc_t                     acc_o,
    output row_pair_t                    rows_o,
    output vec_t                         st_data_o
);

  logic [3:0] count, half;
  logic [5:0] bytes;
  logic dab_load, misalign, crosses_row, start_dmem, start_ptcm, last_row, hole;
  word_t last_byte;
  logic [WP_NUM-1:0] wp_hit;

  assign count = grp_count(mem_i.n);
  assign half = count >> 1;
  assign bytes = {count, 2'b00};
  assign dab_load = mem_i.dab && !mem_i.store;

  // alignment and range
  assign misalign = dab_load ? addr_i[0] : |addr_i[1:0];
  assign crosses_row = ({1'b0, addr_i[4:0]} + bytes) > 6'd32;
  assign start_dmem = (addr_i & ~(DMEM_SIZE - 1)) == DMEM_ADDR;
  assign start_ptcm = (addr_i & ~(PTCM_SIZE - 1)) == PTCM_ADDR;
  assign last_row = &addr_i[$clog2(DMEM_SIZE)-1:5];
  assign last_byte = addr_i + word_t'(bytes) - word_t'(1);
  assign hole = start_dmem && !(dmem_row_present(
      addr_i, DMEM_ROWS
  ) && dmem_row_present(
      last_byte, DMEM_ROWS
  ));

  // watchpoints, any byte of the access in the inclusive range
  for (genvar w = 0; w < WP_NUM; w++) begin : g_wp
    assign wp_hit[w] = wp_en_i[w] && (mem_i.store ? wp_on_store_i[w] : wp_on_load_i[w]) &&
                       (addr_i <= wp_hi_i[w]) && (last_byte >= wp_lo_i[w]);
  end

  always_comb begin
    acc_o              = '0;
    acc_o.valid        = mem_i.valid;
    acc_o.store        = mem_i.store;
    acc_o.dab          = dab_load;
    acc_o.n            = mem_i.n;
    acc_o.route        = mem_i.route;
    acc_o.reg_idx      = mem_i.reg_idx;
    acc_o.addr         = addr_i;
    acc_o.dmem         = start_dmem && !(crosses_row && last_row) && !hole;
    acc_o.ext          = !start_dmem && !start_ptcm;
    acc_o.wp_halt      = wp_hit & ~wp_fault_i;

    acc_o.fault.addr   = addr_i;
    acc_o.fault.detail = 8'(PORT);
    if (|(wp_hit & wp_fault_i)) begin
      acc_o.fault.valid = mem_i.valid;
      acc_o.fault.cause = EXC_WATCH;
    end else if (misalign) begin
      acc_o.fault.valid = mem_i.valid;
      acc_o.fault.cause = EXC_MISALIGN;
    end else if (start_ptcm || (crosses_row && !acc_o.dmem) || hole) begin
      acc_o.fault.valid = mem_i.valid;
      acc_o.fault.cause = EXC_ACCESS;
    end
    if (!mem_i.valid) acc_o.wp_halt = '0;
  end

  // pointer and modifier fields belong to the address unit
  logic unused_fields;
  assign unused_fields = ^{mem_i.ptr, mem_i.mode, mem_i.mreg, mem_i.offset};

  assign rows_o = rows_of(addr_i[ROW_IDX_W+5:1], count);

  // store data in address order
  always_comb begin
    st_data_o = st_x_i;
    case (mem_i.route)
      ROUTE_Y: st_data_o = st_y_i;
      ROUTE_J, ROUTE_K: st_data_o = st_ag_i;
      ROUTE_SPLIT: begin
        for (int k = 0; k < VEC_WORDS; k++) begin
          st_data_o[k] = (4'(k) < half) ? st_x_i[k] : st_y_i[3'(4'(k)-half)];
        end
      end
      default: st_data_o = st_x_i;
    endcase
  end

endmodule
