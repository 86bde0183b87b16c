# The runner replaces @NUM_GROUPS@ with the group count of the run and @RULES@
# with the file of the view rules, or with nothing to leave the inputs free.

# GOLD
read_slang -D SYNTHESIS -G NUM_GROUPS=@NUM_GROUPS@ gold/sby_pkg.sv gold/sby_event_walk.sv gold/sby_event_select.sv @RULES@ --top sby_event_select
prep -top sby_event_select
flatten
chformal -lower
opt_clean
select -set state w:head_r w:group_r w:started_r w:last_r w:trunc_r w:stream_open_r w:count_r w:snap_*_r w:clear_pending_r w:boundary_r w:valid_r w:beat_r w:itag_r w:seg_last_r w:eps_r w:limit_r
tee -q -o rules_gold_@NUM_GROUPS@.txt select -list t:$assume
tee -q -o extra_flops_gold_@NUM_GROUPS@.txt select -list t:*dff* %co:+[Q] w:* %i @state %d
rename -hide w:* @state %d
rename -hide c:*
select -assert-count 18 @state
rename sby_event_select gold
design -stash gold

# GATE
read_slang -D SYNTHESIS -G NUM_GROUPS=@NUM_GROUPS@ gate/sby_pkg.sv gate/sby_event_walk.sv gate/sby_event_select.sv @RULES@ --top sby_event_select
prep -top sby_event_select
flatten
chformal -lower
opt_clean
select -set state w:head_r w:group_r w:started_r w:last_r w:trunc_r w:stream_open_r w:count_r w:snap_*_r w:clear_pending_r w:boundary_r w:valid_r w:beat_r w:itag_r w:seg_last_r w:eps_r w:limit_r
tee -q -o rules_gate_@NUM_GROUPS@.txt select -list t:$assume
tee -q -o extra_flops_gate_@NUM_GROUPS@.txt select -list t:*dff* %co:+[Q] w:* %i @state %d
rename -hide w:* @state %d
rename -hide c:*
select -assert-count 18 @state
rename sby_event_select gate
design -stash gate

# EQUIVALENCE
# The EoC view rules enter both proofs as assumptions on the inputs.
# Only the ports and the state registers keep their names, so every $equiv
# cell sits on a port or a flop output and each proof is the combinational
# cone between them. Internal nets may change meaning in a restructure and
# are not compared. A flop of the gate without a partner stays unmatched and
# is left to equiv_induct.
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 1 -set-assumes
equiv_induct -seq 1 -set-assumes
equiv_status -assert
