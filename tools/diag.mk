# Gate netlist of the tile core for the diagnosis runs

DIAG_DIR := $(CURDIR)/build/diag
DIAG_NETLIST := $(DIAG_DIR)/fz_tile_core_gates.v
DIAG_CORE_LIST := dv/tile/tile_core.f
DIAG_CORE_SOURCES := rtl/fz_pkg.sv $(shell cat $(DIAG_CORE_LIST))

.PHONY: diag-netlist

diag-netlist: $(DIAG_NETLIST)

# Synthesize the core and rename its module, so that it sits beside the behavioural core
$(DIAG_NETLIST): $(DIAG_CORE_LIST) $(DIAG_CORE_SOURCES) tools/diag_netlist.tcl syn/config.mk
	@$(SYNTH_VERSION) > /dev/null || { echo "diag: synthesis tool missing"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "diag: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(DIAG_DIR)
	@rm -f $@
	$(SYNTH) tools/diag_netlist.tcl $(DIAG_DIR) $(DIAG_CORE_LIST) \
	  $(call orfs_var,small,FZ_WC_CELL_LIBS) > $(DIAG_DIR)/netlist.log 2>&1 \
	  || { tail -20 $(DIAG_DIR)/netlist.log; exit 1; }
	sed -e 's/^module fz_tile_core(/module fz_tile_core_gates(/' \
	  $(DIAG_DIR)/fz_tile_core.gates.v > $@.tmp
	@grep -q '^module fz_tile_core_gates(' $@.tmp || { echo "diag: no core module in the netlist"; exit 1; }
	@mv $@.tmp $@
