// Flip the low count bit of one directory entry in the array model (sets below 128)
task automatic flip_dir_bit(int set, int way);
  int position;
  position = 48 * way + 38;
  case (position / 64)
    0: u_dut.u_tagdir.u_dir_ram.g_macro.g_row[0].g_col[0].u_macro.mem[set][position%64] ^= 1'b1;
    1: u_dut.u_tagdir.u_dir_ram.g_macro.g_row[0].g_col[1].u_macro.mem[set][position%64] ^= 1'b1;
    2: u_dut.u_tagdir.u_dir_ram.g_macro.g_row[0].g_col[2].u_macro.mem[set][position%64] ^= 1'b1;
    3: u_dut.u_tagdir.u_dir_ram.g_macro.g_row[0].g_col[3].u_macro.mem[set][position%64] ^= 1'b1;
    4: u_dut.u_tagdir.u_dir_ram.g_macro.g_row[0].g_col[4].u_macro.mem[set][position%64] ^= 1'b1;
    5: u_dut.u_tagdir.u_dir_ram.g_macro.g_row[0].g_col[5].u_macro.mem[set][position%64] ^= 1'b1;
    6: u_dut.u_tagdir.u_dir_ram.g_macro.g_row[0].g_col[6].u_macro.mem[set][position%64] ^= 1'b1;
    7: u_dut.u_tagdir.u_dir_ram.g_macro.g_row[0].g_col[7].u_macro.mem[set][position%64] ^= 1'b1;
    8: u_dut.u_tagdir.u_dir_ram.g_macro.g_row[0].g_col[8].u_macro.mem[set][position%64] ^= 1'b1;
    9: u_dut.u_tagdir.u_dir_ram.g_macro.g_row[0].g_col[9].u_macro.mem[set][position%64] ^= 1'b1;
    10: u_dut.u_tagdir.u_dir_ram.g_macro.g_row[0].g_col[10].u_macro.mem[set][position%64] ^= 1'b1;
    default:
    u_dut.u_tagdir.u_dir_ram.g_macro.g_row[0].g_col[11].u_macro.mem[set][position%64] ^= 1'b1;
  endcase
endtask
