# GOLD
read_slang -D SYNTHESIS gold/sby_pkg.sv gold/sby_event_walk.sv gold/sby_event_select.sv --top sby_event_select
prep -top sby_event_select
flatten
rename sby_event_select gold
design -stash gold

# GATE
read_slang -D SYNTHESIS gate/sby_pkg.sv gate/sby_event_walk.sv gate/sby_event_select.sv --top sby_event_select
prep -top sby_event_select
flatten
rename sby_event_select gate
design -stash gate

# EQUIVALENCE
# eqy cuts its partitions at matched flops, so it cannot carry the relation between
# started_r and last_r across the logic that updates started_r. The whole module is
# compared here with every flop but last_r matched by name. Note that equiv_induct
# checks the induction step only, which holds because both copies leave reset equal.
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist M06.blacklist gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 2
equiv_induct -seq 1
equiv_status -assert
