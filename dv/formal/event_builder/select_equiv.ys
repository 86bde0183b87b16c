# The runner writes the gold and gate blocks ahead of this part, one per
# side, and each stashes its design under the side's name.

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
