# Sourced by synth.sh and equiv.sh, which must keep the same units so that the
# stages of the equivalence check match the netlist of make synth.

# KEPT UNITS
# Each unit that the design instantiates is kept as its own module, so that its
# cells can be counted. A unit that is not instantiated yet is reported as not built.
kept_units() {
  local list=$1
  local units="tap auth cfg pipe node mbc col bira bira_engine rep ist ist_diag regs lbist lbist_mux fbm sched"
  local list_dir files unit
  list_dir=$(dirname "$list")
  files=$(grep -vE '^\s*(#|//|$)' "$list" | sed "s|^|$list_dir/|")
  keep=()
  for unit in $units; do
    if grep -qE "^\s*shk_${unit}(\s|#|$)" $files; then
      keep+=("shk_$unit")
    fi
  done
}
