# =============================================================================
# gls_blocks.mk : Verilator libraries of the unit netlists
# =============================================================================

# Run in the gls-top folder with blocks.mk from syn/gls_top_blocks.py. Each
# library is verilated alone against the wrappers of the libraries below it,
# so no Verilator run holds more than one block. The Verilator runtime is left
# out of the libraries and linked once into the simulator.
QM_GLS_MODELS ?=
QM_GLS_OPT    ?=
QM_VL_FLAGS    = -Wno-fatal -Wno-lint -Wno-style

qm_time = /usr/bin/time -a -o times.txt -f "$(1) %e s %M kB"

define qm_verilate
	@mkdir -p log obj
	@echo "verilate $(1)"
	@$(call qm_time,verilate $(1)) verilator --cc --lib-create $(1) --top-module $(1) $(QM_VL_FLAGS) \
	  $(QM_GLS_MODELS) $(2) netlist/$(1).v -y netlist -Mdir obj/$(1) \
	  > log/$(1).log 2>&1 || { tail -20 log/$(1).log; exit 1; }
endef

define qm_compile
	@echo "compile $(1)"
	@$(call qm_time,compile $(1)) $(MAKE) --no-print-directory -C obj/$(1) -f V$(1).mk \
	  lib$(1).a VK_GLOBAL_OBJS= $(QM_GLS_OPT) \
	  > log/$(1).make.log 2>&1 || { tail -20 log/$(1).make.log; exit 1; }
endef

include blocks.mk
