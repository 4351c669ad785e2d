# SIMULATOR, VERILATOR FRONT END
# $(call sim_verilate,VERILATOR_ARGUMENTS), run from the repository root
sim_verilate = command -v poppy > /dev/null || { echo "poppy not found" >&2; exit 1; }; \
  poppy verilate $(1)
