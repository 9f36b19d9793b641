# Equivalence of one module in two trees, named by GOLD, GATE and TOP in the environment

# Read each side as the elaboration check does
foreach side {gold gate} {
  cd $::env([string toupper $side])
  yosys read_slang -D SYNTHESIS -I rtl/include -f rtl/hnd_top.f --top $::env(TOP)
  yosys hierarchy -check -top $::env(TOP)
  yosys proc
  yosys flatten
  yosys memory
  yosys async2sync
  yosys opt_clean
  yosys rename $::env(TOP) $side
  yosys design -stash $side
}

# Match by name, then prove
yosys design -copy-from gold -as gold gold
yosys design -copy-from gate -as gate gate
yosys equiv_make gold gate equiv
yosys hierarchy -top equiv
yosys equiv_simple -seq 4
# The induction starts from any state, so a difference seen only in unreachable states
# still fails the proof
yosys equiv_induct -seq 4
yosys equiv_status -assert
