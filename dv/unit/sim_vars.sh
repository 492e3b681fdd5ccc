# Simulator command words from the tool include, for the unit run scripts.
# Sourced from the repository root; a word the include lacks stays empty, and the
# caller fails its runs.
tool_var() {
  printf 'include tools/tools.mk\nprint:\n\t@echo $(%s)\n' "$1" | make -s --no-print-directory -f - print
}
sim=$(tool_var SIM) || sim=
sim_top=$(tool_var SIM_TOP) || sim_top=
sim_seed=$(tool_var SIM_SEED) || sim_seed=
sim_define=$(tool_var SIM_DEFINE) || sim_define=
