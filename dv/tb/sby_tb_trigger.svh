class sby_tb_trigger;
  int index;  // accepted-trigger number in the epoch
  int tag;
  int itagl;
  longint cmd_cycle;  // cycle of the command's last symbol
  longint accept_cycle;  // cycle of o_mat_trig
  sby_tb_region_t regions[$];  // ascending ccol, then qrow
  int num_hits;
  bit cause_clear;
  bit cause_late;
  bit cause_overflow;
  bit cause_column_error;

  function new(int index, int tag, int itagl, longint cmd_cycle, longint accept_cycle);
    this.index = index;
    this.tag = tag;
    this.itagl = itagl;
    this.cmd_cycle = cmd_cycle;
    this.accept_cycle = accept_cycle;
  endfunction

  function bit external_cause();
    return cause_clear || cause_late || cause_overflow || cause_column_error;
  endfunction

  function string causes();
    string text = "";
    if (cause_clear) text = {text, " clear"};
    if (cause_late) text = {text, " late-column"};
    if (cause_overflow) text = {text, " overflow"};
    if (cause_column_error) text = {text, " column-error"};
    return (text == "") ? " none" : text;
  endfunction
endclass
