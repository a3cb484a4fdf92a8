`include "smg_assert.svh"

module smg_lsu_port
  import smg_pkg::*;
  import smg_mem_pkg::*;
#(
    parameter logic        PORT      = 1'b0,
    parameter word_t       DMEM_ADDR = smg_pkg::DMEM_BASE,
    parameter word_t       PTCM_ADDR = smg_pkg::PTCM_BASE,
    parameter int unsigned DMEM_ROWS = smg_pkg::HB_ROWS,
    parameter bit          DCACHE_EN = 1'b1,
    parameter word_t       DEV_ADDR  = smg_pkg::DEVICE_BASE
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  mem_dec_t                     mem_i,
    input  word_t                        addr_i,
    input  word_t                        addr_up_i,
    input  vec_t                         st_x_i,
    input  vec_t                         st_y_i,
    input  vec_t                         st_ag_i,
    input  logic                         dc_en_i,
    output mem_acc_t                     acc_o,
    output row_pair_t                    rows_o,
    output vec_t                         st_data_o,
    input  mem_acc_t                     e2_acc_i,
    input  logic                         e2_two_side_i,
    input  logic      [WP_NUM-1:0][31:0] wp_lo_i,
    input  logic      [WP_NUM-1:0][31:0] wp_hi_i,
    input  logic      [WP_NUM-1:0]       wp_en_i,
    input  logic      [WP_NUM-1:0]       wp_on_load_i,
    input  logic      [WP_NUM-1:0]       wp_on_store_i,
    input  logic      [WP_NUM-1:0]       wp_fault_i,
    output mem_acc_t                     e2_acc_o
);

  // e1: what the request needs

  logic [3:0] count, half;
  logic [5:0] bytes;
  logic dab_load, misalign, crosses_row, start_dmem, start_ptcm, last_row, hole;

  assign count = grp_count(mem_i.n);
  assign half = count >> 1;
  assign bytes = {count, 2'b00};
  assign dab_load = mem_i.dab && !mem_i.store;

  assign misalign = dab_load ? addr_i[0] : |addr_i[1:0];
  assign crosses_row = ({1'b0, addr_i[4:0]} + bytes) > 6'd32;
  assign start_dmem = (addr_i & ~(DMEM_SIZE - 1)) == DMEM_ADDR;
  assign start_ptcm = (addr_i & ~(PTCM_SIZE - 1)) == PTCM_ADDR;
  assign last_row = &addr_i[$clog2(DMEM_SIZE)-1:5];

  // rows past the built depth; the last byte of a crossing access lies in the row of the
  // address plus 32
  assign hole = start_dmem && !(dmem_row_present(
      addr_i, DMEM_ROWS
  ) && (!crosses_row || dmem_row_present(
      addr_up_i, DMEM_ROWS
  )));

  // A load that only a watchpoint will fault still asks for its rows. The read changes
  // nothing, and it keeps the range compares off the request path.
  always_comb begin
    acc_o         = '0;
    acc_o.valid   = mem_i.valid;
    acc_o.store   = mem_i.store;
    acc_o.dab     = dab_load;
    acc_o.n       = mem_i.n;
    acc_o.route   = mem_i.route;
    acc_o.reg_idx = mem_i.reg_idx;
    acc_o.addr    = addr_i;
    acc_o.dmem    = start_dmem && !(crosses_row && last_row) && !hole;
    acc_o.ext     = !start_dmem && !start_ptcm;
    acc_o.cached  = DCACHE_EN && dc_en_i && mem_i.valid && acc_o.ext && addr_i < DEV_ADDR;
    acc_o.load    = mem_i.valid && !mem_i.store && acc_o.dmem && !misalign;
  end

  // pointer and modifier fields belong to the address unit
  logic unused_fields;
  assign unused_fields = ^{mem_i.ptr, mem_i.mode, mem_i.mreg, mem_i.offset};

  // the even row comes from the address plus 32, which the address unit adds beside the
  // address, so that no increment follows it
  // The row of the start is always touched and the next one only when the access crosses,
  // which the request takes without the word masks.
  logic [4:0] end_word;
  logic second_row;

  assign end_word   = {2'b00, addr_i[4:2]} + {1'b0, count} + 5'(addr_i[1]);
  assign second_row = end_word > 5'd8;

  always_comb begin
    rows_o          = rows_of(addr_i[ROW_IDX_W+5:1], count);
    rows_o.even_idx = addr_up_i[ROW_IDX_W+5:6];
    rows_o.even     = !addr_i[5] || second_row;
    rows_o.odd      = addr_i[5] || second_row;
  end

  logic unused_up;
  assign unused_up = ^{addr_up_i[XLEN-1:ROW_IDX_W+6], addr_up_i[5:0]};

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

  // e2: fault causes and watchpoints, from the registered access

  word_t e2_addr, last_byte;
  logic [5:0] e2_bytes;
  logic e2_misalign, e2_crosses_row, e2_start_ptcm;
  logic [WP_NUM-1:0] wp_hit;

  assign e2_addr = e2_acc_i.addr;
  assign e2_bytes = {grp_count(e2_acc_i.n), 2'b00};
  assign e2_misalign = e2_acc_i.dab ? e2_addr[0] : |e2_addr[1:0];
  assign e2_crosses_row = ({1'b0, e2_addr[4:0]} + e2_bytes) > 6'd32;
  assign e2_start_ptcm = (e2_addr & ~(PTCM_SIZE - 1)) == PTCM_ADDR;
  assign last_byte = e2_addr + word_t'(e2_bytes) - word_t'(1);

  // watchpoints, any byte of the access in the inclusive range
  for (genvar w = 0; w < WP_NUM; w++) begin : g_wp
    assign wp_hit[w] = wp_en_i[w] && (e2_acc_i.store ? wp_on_store_i[w] : wp_on_load_i[w]) &&
                       (e2_addr <= wp_hi_i[w]) && (last_byte >= wp_lo_i[w]);
  end

  // causes in the order of their rank
  always_comb begin
    e2_acc_o              = e2_acc_i;
    e2_acc_o.wp_halt      = e2_acc_i.valid ? (wp_hit & ~wp_fault_i) : '0;
    e2_acc_o.fault        = '0;
    e2_acc_o.fault.addr   = e2_addr;
    e2_acc_o.fault.detail = 8'(PORT);
    if (|(wp_hit & wp_fault_i)) begin
      e2_acc_o.fault.valid = e2_acc_i.valid;
      e2_acc_o.fault.cause = EXC_WATCH;
    end else if (e2_misalign) begin
      e2_acc_o.fault.valid = e2_acc_i.valid;
      e2_acc_o.fault.cause = EXC_MISALIGN;
    end else if (e2_start_ptcm || (e2_crosses_row && !e2_acc_i.dmem) ||
                 (!e2_acc_i.dmem && !e2_acc_i.ext) || e2_two_side_i) begin
      e2_acc_o.fault.valid = e2_acc_i.valid;
      e2_acc_o.fault.cause = EXC_ACCESS;
    end
  end

  `SMG_ASSERT(UpperRow_A, mem_i.valid |-> addr_up_i[ROW_IDX_W+5:6] == rows_of(
                          addr_i[ROW_IDX_W+5:1], count).even_idx)
  `SMG_ASSERT(LoadIsDmem_A, acc_o.load |-> acc_o.dmem && !acc_o.ext)
  `SMG_ASSERT(
      RequestNotFaulted_A,
      e2_acc_i.load |-> !e2_misalign && !e2_start_ptcm && !(e2_crosses_row && !e2_acc_i.dmem))

endmodule
