package smg_tb_boot_pkg;

  import smg_pkg::*;

  // reference model run alone from the program image to its end line
  import "DPI-C" function int smg_boot_build(
    input string test,
    input int seed,
    input int fpu_en,
    input int icache_en,
    input int blocks
  );
  import "DPI-C" function int unsigned smg_boot_start_pc();
  import "DPI-C" function int unsigned smg_boot_end_pc();
  import "DPI-C" function longint smg_boot_lines();
  import "DPI-C" function int smg_boot_passed();
  import "DPI-C" function int unsigned smg_boot_info_addr();
  import "DPI-C" function int unsigned smg_boot_tcm_word(input int unsigned offset);
  import "DPI-C" function int unsigned smg_boot_dmem_word(input int unsigned addr);
  import "DPI-C" function int unsigned smg_boot_final_word(input int unsigned addr);
  import "DPI-C" function int smg_boot_counter_word(input int unsigned addr);
  import "DPI-C" function int smg_boot_written(input int unsigned addr);
  import "DPI-C" function int smg_boot_row_used(input int unsigned row_addr);
  import "DPI-C" function int smg_boot_ext_count();
  import "DPI-C" function int unsigned smg_boot_ext_addr(input int i);
  import "DPI-C" function int smg_boot_reg(
    input int file,
    input int index,
    output int unsigned value
  );

  localparam int unsigned ROW_BYTES = ROW_W / 8;
  localparam int unsigned BURST_ROWS = 16;
  localparam int unsigned BURST_BYTES = BURST_ROWS * ROW_BYTES;
  localparam word_t DMEM_END = DMEM_BASE + DMEM_SIZE;
  localparam word_t PASS_WORD = 32'h600D_C0DE;
  localparam word_t RESULT_ADDR = 32'h0000_0000;

  // debug register files and how many registers each holds; Z, W, ZA and WA only with four blocks
  localparam int unsigned REG_FILES = 12;
  localparam int unsigned REG_FILES_TWO_BLOCKS = 8;
  localparam int unsigned REG_COUNT[REG_FILES] = '{64, 64, 32, 32, 32, 16, 16, 256, 64, 64, 16, 16};

  // info block of a four-block kernel, in words
  localparam int unsigned INFO_USEFUL = 6;
  localparam int unsigned INFO_PEAK = 7;
  localparam int unsigned INFO_PASSES = 8;
  localparam int unsigned INFO_PASS0 = 9;
  localparam int unsigned INFO_PASS_WORDS = 4;

  function automatic string reg_file_name(int file);
    case (file)
      0: return "X";
      1: return "Y";
      2: return "J";
      3: return "K";
      4: return "JB/JL/KB/KL";
      5: return "XA";
      6: return "YA";
      7: return "SYS";
      8: return "Z";
      9: return "W";
      10: return "ZA";
      default: return "WA";
    endcase
  endfunction

  // the program TCM image row at a byte offset
  function automatic logic [ROW_W-1:0] tcm_row(int unsigned offset);
    logic [ROW_W-1:0] row;
    for (int i = 0; i < VEC_WORDS; i++) row[32*i+:32] = smg_boot_tcm_word(offset + 4 * i);
    return row;
  endfunction

  function automatic logic [ROW_W-1:0] dmem_row(word_t addr);
    logic [ROW_W-1:0] row;
    for (int i = 0; i < VEC_WORDS; i++) row[32*i+:32] = smg_boot_dmem_word(addr + 4 * i);
    return row;
  endfunction

endpackage
