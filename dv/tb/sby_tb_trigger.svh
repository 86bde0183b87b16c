class sby_tb_trigger;
  int index;  // accepted-trigger number in the epoch
  int tag;
  int itagl;
  longint cmd_cycle;  // cycle of the command's last symbol
  longint accept_cycle;  // cycle of o_mat_trig
  sby_tb_region_t regions[$];  // ascending ccol, then qrow
  int num_hits;
  int group_regions[COLUMN_GROUPS];
  int group_widest[COLUMN_GROUPS];  // regions of the group's fullest column
  bit [COLUMN_GROUPS-1:0] cause_groups;  // segments with a timeout, bus error or overflow
  bit [COLUMN_GROUPS-1:0] fault_groups;  // segments with a timeout or bus error
  bit [COLUMN_GROUPS-1:0] overflow_groups;  // segments that may overflow
  bit [COLUMN_GROUPS-1:0] exact_groups;  // segments set up for the exact capacity case
  bit cause_clear;
  bit cause_late;
  bit cause_overflow;
  bit cause_column_error;
  bit truncation_logged;  // handed to the cover once

  function new(int index, int tag, int itagl, longint cmd_cycle, longint accept_cycle);
    this.index = index;
    this.tag = tag;
    this.itagl = itagl;
    this.cmd_cycle = cmd_cycle;
    this.accept_cycle = accept_cycle;
  endfunction

  function void count_regions();
    int column_regions[MATRIX_CCOLS];
    int group;
    foreach (column_regions[c]) column_regions[c] = 0;
    foreach (group_regions[g]) group_regions[g] = 0;
    foreach (group_widest[g]) group_widest[g] = 0;
    foreach (regions[i]) column_regions[regions[i].ccol-1]++;
    foreach (column_regions[c]) begin
      group = c / GROUP_CCOLS;
      group_regions[group] += column_regions[c];
      if (column_regions[c] > group_widest[group]) group_widest[group] = column_regions[c];
    end
  endfunction

  function void late_column(int column);
    cause_late = 1;
    cause_groups[column/GROUP_CCOLS] = 1;
    fault_groups[column/GROUP_CCOLS] = 1;
  endfunction

  function void error_column(int column);
    cause_column_error = 1;
    cause_groups[column/GROUP_CCOLS] = 1;
    fault_groups[column/GROUP_CCOLS] = 1;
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
