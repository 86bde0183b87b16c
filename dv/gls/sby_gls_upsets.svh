// UPSETS ON THE NETLIST
// Every unit and every register voter keeps its own module in the netlist,
// so a copy is reached by its RTL instance path. Each bit of a copy is a
// flop named after the bit and its reset value (SDFFE_PN0P or PN1P), whose
// state is a variable named IQ after the Liberty function. The state is
// forced and released before the next edge, so the flop holds the wrong
// value for one edge as in the RTL test. A name missing from the netlist
// stops the build of the netlist testbench.
`define SBY_FORMAT_COPY1 format_copy1()
`define SBY_ALLOC_COPY0 alloc_copy0()
`define SBY_ALLOC_COPY2 alloc_copy2()

function automatic logic [4:0] format_copy1();
  return {
      tb_top.u_dut.u_regs.u_format.u_copy1.\value_r[4] ,
      tb_top.u_dut.u_regs.u_format.u_copy1.\value_r[3] ,
      tb_top.u_dut.u_regs.u_format.u_copy1.\value_r[2] ,
      tb_top.u_dut.u_regs.u_format.u_copy1.\value_r[1] ,
      tb_top.u_dut.u_regs.u_format.u_copy1.\value_r[0]
  };
endfunction

function automatic logic [6:0] alloc_copy0();
  return {
      tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy0.\value_r[6] ,
      tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy0.\value_r[5] ,
      tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy0.\value_r[4] ,
      tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy0.\value_r[3] ,
      tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy0.\value_r[2] ,
      tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy0.\value_r[1] ,
      tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy0.\value_r[0]
  };
endfunction

function automatic logic [6:0] alloc_copy2();
  return {
      tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\value_r[6] ,
      tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\value_r[5] ,
      tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\value_r[4] ,
      tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\value_r[3] ,
      tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\value_r[2] ,
      tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\value_r[1] ,
      tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\value_r[0]
  };
endfunction

task automatic upset_format_copy(logic [4:0] wrong);
  @(posedge i_clk);
  #1;
  force tb_top.u_dut.u_regs.u_format.u_copy1.\o_q[0]$_SDFFE_PN0P_/IQ = wrong[0];
  force tb_top.u_dut.u_regs.u_format.u_copy1.\o_q[1]$_SDFFE_PN1P_/IQ = wrong[1];
  force tb_top.u_dut.u_regs.u_format.u_copy1.\o_q[2]$_SDFFE_PN0P_/IQ = wrong[2];
  force tb_top.u_dut.u_regs.u_format.u_copy1.\o_q[3]$_SDFFE_PN0P_/IQ = wrong[3];
  force tb_top.u_dut.u_regs.u_format.u_copy1.\o_q[4]$_SDFFE_PN0P_/IQ = wrong[4];
  #1;
  release tb_top.u_dut.u_regs.u_format.u_copy1.\o_q[0]$_SDFFE_PN0P_/IQ ;
  release tb_top.u_dut.u_regs.u_format.u_copy1.\o_q[1]$_SDFFE_PN1P_/IQ ;
  release tb_top.u_dut.u_regs.u_format.u_copy1.\o_q[2]$_SDFFE_PN0P_/IQ ;
  release tb_top.u_dut.u_regs.u_format.u_copy1.\o_q[3]$_SDFFE_PN0P_/IQ ;
  release tb_top.u_dut.u_regs.u_format.u_copy1.\o_q[4]$_SDFFE_PN0P_/IQ ;
endtask

task automatic upset_alloc_copy(logic [6:0] wrong);
  @(posedge i_clk);
  #1;
  force tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\o_q[0]$_SDFFE_PN0P_/IQ = wrong[0];
  force tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\o_q[1]$_SDFFE_PN0P_/IQ = wrong[1];
  force tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\o_q[2]$_SDFFE_PN0P_/IQ = wrong[2];
  force tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\o_q[3]$_SDFFE_PN0P_/IQ = wrong[3];
  force tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\o_q[4]$_SDFFE_PN0P_/IQ = wrong[4];
  force tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\o_q[5]$_SDFFE_PN0P_/IQ = wrong[5];
  force tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\o_q[6]$_SDFFE_PN0P_/IQ = wrong[6];
  #1;
  release tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\o_q[0]$_SDFFE_PN0P_/IQ ;
  release tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\o_q[1]$_SDFFE_PN0P_/IQ ;
  release tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\o_q[2]$_SDFFE_PN0P_/IQ ;
  release tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\o_q[3]$_SDFFE_PN0P_/IQ ;
  release tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\o_q[4]$_SDFFE_PN0P_/IQ ;
  release tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\o_q[5]$_SDFFE_PN0P_/IQ ;
  release tb_top.u_dut.u_trigger_mgr.u_alloc_ptr.u_copy2.\o_q[6]$_SDFFE_PN0P_/IQ ;
endtask

// UPSETS OF THE TIMESTAMP COUNTER AND TABLE
// The counter's copies load in every cycle, so their flops are taken to
// have no enable (SDFF_PN0). The table entry of ITAG 5 holds the timestamp
// above the 8-bit tag, and only its timestamp bits are flipped.
function automatic logic [15:0] count_copy0();
  return {
      tb_top.u_dut.u_timestamp.u_count.u_copy0.\value_r[15] ,
      tb_top.u_dut.u_timestamp.u_count.u_copy0.\value_r[14] ,
      tb_top.u_dut.u_timestamp.u_count.u_copy0.\value_r[13] ,
      tb_top.u_dut.u_timestamp.u_count.u_copy0.\value_r[12] ,
      tb_top.u_dut.u_timestamp.u_count.u_copy0.\value_r[11] ,
      tb_top.u_dut.u_timestamp.u_count.u_copy0.\value_r[10] ,
      tb_top.u_dut.u_timestamp.u_count.u_copy0.\value_r[9] ,
      tb_top.u_dut.u_timestamp.u_count.u_copy0.\value_r[8] ,
      tb_top.u_dut.u_timestamp.u_count.u_copy0.\value_r[7] ,
      tb_top.u_dut.u_timestamp.u_count.u_copy0.\value_r[6] ,
      tb_top.u_dut.u_timestamp.u_count.u_copy0.\value_r[5] ,
      tb_top.u_dut.u_timestamp.u_count.u_copy0.\value_r[4] ,
      tb_top.u_dut.u_timestamp.u_count.u_copy0.\value_r[3] ,
      tb_top.u_dut.u_timestamp.u_count.u_copy0.\value_r[2] ,
      tb_top.u_dut.u_timestamp.u_count.u_copy0.\value_r[1] ,
      tb_top.u_dut.u_timestamp.u_count.u_copy0.\value_r[0] 
  };
endfunction
function automatic logic [15:0] count_copy1();
  return {
      tb_top.u_dut.u_timestamp.u_count.u_copy1.\value_r[15] ,
      tb_top.u_dut.u_timestamp.u_count.u_copy1.\value_r[14] ,
      tb_top.u_dut.u_timestamp.u_count.u_copy1.\value_r[13] ,
      tb_top.u_dut.u_timestamp.u_count.u_copy1.\value_r[12] ,
      tb_top.u_dut.u_timestamp.u_count.u_copy1.\value_r[11] ,
      tb_top.u_dut.u_timestamp.u_count.u_copy1.\value_r[10] ,
      tb_top.u_dut.u_timestamp.u_count.u_copy1.\value_r[9] ,
      tb_top.u_dut.u_timestamp.u_count.u_copy1.\value_r[8] ,
      tb_top.u_dut.u_timestamp.u_count.u_copy1.\value_r[7] ,
      tb_top.u_dut.u_timestamp.u_count.u_copy1.\value_r[6] ,
      tb_top.u_dut.u_timestamp.u_count.u_copy1.\value_r[5] ,
      tb_top.u_dut.u_timestamp.u_count.u_copy1.\value_r[4] ,
      tb_top.u_dut.u_timestamp.u_count.u_copy1.\value_r[3] ,
      tb_top.u_dut.u_timestamp.u_count.u_copy1.\value_r[2] ,
      tb_top.u_dut.u_timestamp.u_count.u_copy1.\value_r[1] ,
      tb_top.u_dut.u_timestamp.u_count.u_copy1.\value_r[0] 
  };
endfunction
task automatic upset_count_copy(logic [15:0] flip);
  logic [15:0] wrong;
  @(posedge i_clk);
  #1;
  wrong = count_copy1() ^ flip;
  force tb_top.u_dut.u_timestamp.u_count.u_copy1.\o_q[0]$_SDFF_PN0_/IQ = wrong[0];
  force tb_top.u_dut.u_timestamp.u_count.u_copy1.\o_q[1]$_SDFF_PN0_/IQ = wrong[1];
  force tb_top.u_dut.u_timestamp.u_count.u_copy1.\o_q[2]$_SDFF_PN0_/IQ = wrong[2];
  force tb_top.u_dut.u_timestamp.u_count.u_copy1.\o_q[3]$_SDFF_PN0_/IQ = wrong[3];
  force tb_top.u_dut.u_timestamp.u_count.u_copy1.\o_q[4]$_SDFF_PN0_/IQ = wrong[4];
  force tb_top.u_dut.u_timestamp.u_count.u_copy1.\o_q[5]$_SDFF_PN0_/IQ = wrong[5];
  force tb_top.u_dut.u_timestamp.u_count.u_copy1.\o_q[6]$_SDFF_PN0_/IQ = wrong[6];
  force tb_top.u_dut.u_timestamp.u_count.u_copy1.\o_q[7]$_SDFF_PN0_/IQ = wrong[7];
  force tb_top.u_dut.u_timestamp.u_count.u_copy1.\o_q[8]$_SDFF_PN0_/IQ = wrong[8];
  force tb_top.u_dut.u_timestamp.u_count.u_copy1.\o_q[9]$_SDFF_PN0_/IQ = wrong[9];
  force tb_top.u_dut.u_timestamp.u_count.u_copy1.\o_q[10]$_SDFF_PN0_/IQ = wrong[10];
  force tb_top.u_dut.u_timestamp.u_count.u_copy1.\o_q[11]$_SDFF_PN0_/IQ = wrong[11];
  force tb_top.u_dut.u_timestamp.u_count.u_copy1.\o_q[12]$_SDFF_PN0_/IQ = wrong[12];
  force tb_top.u_dut.u_timestamp.u_count.u_copy1.\o_q[13]$_SDFF_PN0_/IQ = wrong[13];
  force tb_top.u_dut.u_timestamp.u_count.u_copy1.\o_q[14]$_SDFF_PN0_/IQ = wrong[14];
  force tb_top.u_dut.u_timestamp.u_count.u_copy1.\o_q[15]$_SDFF_PN0_/IQ = wrong[15];
  #1;
  release tb_top.u_dut.u_timestamp.u_count.u_copy1.\o_q[0]$_SDFF_PN0_/IQ ;
  release tb_top.u_dut.u_timestamp.u_count.u_copy1.\o_q[1]$_SDFF_PN0_/IQ ;
  release tb_top.u_dut.u_timestamp.u_count.u_copy1.\o_q[2]$_SDFF_PN0_/IQ ;
  release tb_top.u_dut.u_timestamp.u_count.u_copy1.\o_q[3]$_SDFF_PN0_/IQ ;
  release tb_top.u_dut.u_timestamp.u_count.u_copy1.\o_q[4]$_SDFF_PN0_/IQ ;
  release tb_top.u_dut.u_timestamp.u_count.u_copy1.\o_q[5]$_SDFF_PN0_/IQ ;
  release tb_top.u_dut.u_timestamp.u_count.u_copy1.\o_q[6]$_SDFF_PN0_/IQ ;
  release tb_top.u_dut.u_timestamp.u_count.u_copy1.\o_q[7]$_SDFF_PN0_/IQ ;
  release tb_top.u_dut.u_timestamp.u_count.u_copy1.\o_q[8]$_SDFF_PN0_/IQ ;
  release tb_top.u_dut.u_timestamp.u_count.u_copy1.\o_q[9]$_SDFF_PN0_/IQ ;
  release tb_top.u_dut.u_timestamp.u_count.u_copy1.\o_q[10]$_SDFF_PN0_/IQ ;
  release tb_top.u_dut.u_timestamp.u_count.u_copy1.\o_q[11]$_SDFF_PN0_/IQ ;
  release tb_top.u_dut.u_timestamp.u_count.u_copy1.\o_q[12]$_SDFF_PN0_/IQ ;
  release tb_top.u_dut.u_timestamp.u_count.u_copy1.\o_q[13]$_SDFF_PN0_/IQ ;
  release tb_top.u_dut.u_timestamp.u_count.u_copy1.\o_q[14]$_SDFF_PN0_/IQ ;
  release tb_top.u_dut.u_timestamp.u_count.u_copy1.\o_q[15]$_SDFF_PN0_/IQ ;
endtask
function automatic bit count_copies_agree();
  return count_copy1() === count_copy0();
endfunction

function automatic logic [23:0] entry_copy0();
  return {
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy0.\value_r[23] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy0.\value_r[22] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy0.\value_r[21] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy0.\value_r[20] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy0.\value_r[19] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy0.\value_r[18] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy0.\value_r[17] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy0.\value_r[16] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy0.\value_r[15] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy0.\value_r[14] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy0.\value_r[13] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy0.\value_r[12] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy0.\value_r[11] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy0.\value_r[10] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy0.\value_r[9] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy0.\value_r[8] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy0.\value_r[7] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy0.\value_r[6] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy0.\value_r[5] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy0.\value_r[4] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy0.\value_r[3] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy0.\value_r[2] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy0.\value_r[1] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy0.\value_r[0] 
  };
endfunction
function automatic logic [23:0] entry_copy2();
  return {
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\value_r[23] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\value_r[22] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\value_r[21] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\value_r[20] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\value_r[19] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\value_r[18] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\value_r[17] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\value_r[16] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\value_r[15] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\value_r[14] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\value_r[13] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\value_r[12] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\value_r[11] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\value_r[10] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\value_r[9] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\value_r[8] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\value_r[7] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\value_r[6] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\value_r[5] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\value_r[4] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\value_r[3] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\value_r[2] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\value_r[1] ,
      tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\value_r[0] 
  };
endfunction
task automatic upset_entry_copy(logic [15:0] flip);
  logic [23:0] wrong;
  @(posedge i_clk);
  #1;
  wrong = entry_copy2() ^ {flip, 8'h00};
  force tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\o_q[8]$_SDFFE_PN0P_/IQ = wrong[8];
  force tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\o_q[9]$_SDFFE_PN0P_/IQ = wrong[9];
  force tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\o_q[10]$_SDFFE_PN0P_/IQ = wrong[10];
  force tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\o_q[11]$_SDFFE_PN0P_/IQ = wrong[11];
  force tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\o_q[12]$_SDFFE_PN0P_/IQ = wrong[12];
  force tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\o_q[13]$_SDFFE_PN0P_/IQ = wrong[13];
  force tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\o_q[14]$_SDFFE_PN0P_/IQ = wrong[14];
  force tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\o_q[15]$_SDFFE_PN0P_/IQ = wrong[15];
  force tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\o_q[16]$_SDFFE_PN0P_/IQ = wrong[16];
  force tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\o_q[17]$_SDFFE_PN0P_/IQ = wrong[17];
  force tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\o_q[18]$_SDFFE_PN0P_/IQ = wrong[18];
  force tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\o_q[19]$_SDFFE_PN0P_/IQ = wrong[19];
  force tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\o_q[20]$_SDFFE_PN0P_/IQ = wrong[20];
  force tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\o_q[21]$_SDFFE_PN0P_/IQ = wrong[21];
  force tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\o_q[22]$_SDFFE_PN0P_/IQ = wrong[22];
  force tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\o_q[23]$_SDFFE_PN0P_/IQ = wrong[23];
  #1;
  release tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\o_q[8]$_SDFFE_PN0P_/IQ ;
  release tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\o_q[9]$_SDFFE_PN0P_/IQ ;
  release tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\o_q[10]$_SDFFE_PN0P_/IQ ;
  release tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\o_q[11]$_SDFFE_PN0P_/IQ ;
  release tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\o_q[12]$_SDFFE_PN0P_/IQ ;
  release tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\o_q[13]$_SDFFE_PN0P_/IQ ;
  release tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\o_q[14]$_SDFFE_PN0P_/IQ ;
  release tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\o_q[15]$_SDFFE_PN0P_/IQ ;
  release tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\o_q[16]$_SDFFE_PN0P_/IQ ;
  release tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\o_q[17]$_SDFFE_PN0P_/IQ ;
  release tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\o_q[18]$_SDFFE_PN0P_/IQ ;
  release tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\o_q[19]$_SDFFE_PN0P_/IQ ;
  release tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\o_q[20]$_SDFFE_PN0P_/IQ ;
  release tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\o_q[21]$_SDFFE_PN0P_/IQ ;
  release tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\o_q[22]$_SDFFE_PN0P_/IQ ;
  release tb_top.u_dut.u_trigger_mgr.\g_tag[5].u_tag .u_copy2.\o_q[23]$_SDFFE_PN0P_/IQ ;
endtask
function automatic bit entry_copies_agree();
  return entry_copy2() === entry_copy0();
endfunction
