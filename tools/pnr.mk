# Read by the flow's make beside its own Makefile (make -f $FLOW_HOME/Makefile -f tools/pnr.mk)

# Synthesis of the layout netlist
# gatesyn --orfs reads the flow's own variables, which the flow's Makefile exports
# to this recipe. It writes 1_2_yosys.v and 1_synth.sdc, and the flow's next step
# wants 1_2_yosys.sdc beside the netlist, as its own synthesis step leaves it.
# The stages serve the equivalence check of the routed netlist.
export PNR_TOOL = laypnr
export SYNTH_GATESYN_STAGES = $(RESULTS_DIR)/1_2_stages

# Synthesis target
.PHONY: hyd-gatesyn
hyd-gatesyn:
	rm -rf $(RESULTS_DIR) $(REPORTS_DIR) $(LOG_DIR)
	mkdir -p $(RESULTS_DIR) $(REPORTS_DIR) $(LOG_DIR) $(OBJECTS_DIR)
	set -o pipefail; $(TIME_CMD) gatesyn --run-record $(REPORTS_DIR)/1_2_yosys.run.json --orfs 2>&1 | \
	  tee $(LOG_DIR)/1_2_yosys.log
	cp $(SDC_FILE) $(RESULTS_DIR)/1_2_yosys.sdc

# Clock tree skew
# laypnr's tree builder spends skew on data paths unless -max_skew bounds it. In the
# slice that left register clocks from about 240 to 620 ps after the edge, and hold
# repair padded the split inputs up to the latest of them, which cost the same
# inputs' setup paths into the issue stage up to 66 ps. With a bound of 150 ps
# the slice's register clocks came within 286 to 447 ps at the slow corner.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -max_skew 150
