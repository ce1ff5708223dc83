# Gate-level simulation of the synthesized block (outside CI, needs FLOW_HOME)

# PAYLOAD_FP16=1 takes the FP16 build, in folders of its own. GATE_KEEP=1 takes a netlist
# with ath_ingest and ath_dispatch named in SYNTH_KEEP_MODULES too, which flattens their own
# submodules into them, synthesized in a flow variant of its own.
GATE_KEEP ?= 0
GATE_KEEP_ON := $(filter 1,$(GATE_KEEP))
GATE_VARIANT := $(SYNTH_VARIANT)$(if $(GATE_KEEP_ON),_keep)
GATE_KEEP_CONFIG := $(if $(GATE_KEEP_ON),dv/gate/keep_config.mk)
GATE_DIR := $(BUILD)/$(if $(BUILD_FP16),gate_fp16,gate)$(if $(GATE_KEEP_ON),_keep)
GATE_SYN_NETLIST := $(BUILD)/syn/results/asap7/ath_rsu/$(GATE_VARIANT)/1_2_yosys.v
GATE_NETLIST ?= $(GATE_SYN_NETLIST)
GATE_WRAPPER ?= dv/gate/tb_gate_rsu.sv
GATE_TEST ?= smoke

# RVT cell models of the PDK as the flow installs them, and our own fakeram models
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(addprefix $(GATE_CELL_DIR)/asap7sc7p5t_,AO_RVT_TT_201020.v OA_RVT_TT_201020.v \
	SIMPLE_RVT_TT_201020.v INVBUF_RVT_TT_201020.v SEQ_RVT_TT_220101.v)
GATE_MODELS = $(GATE_CELLS) syn/fakeram_models.v

# Liberty files of the flow's synthesis corner. The cell functions come from them, the
# fakerams stay black boxes for syn/fakeram_models.v.
GATE_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
GATE_LIBS = $(addprefix $(GATE_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
	INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
	SIMPLE_RVT_SS_nldm_211120.lib.gz)
GATE_RAM_LIBS = $(addprefix $(GATE_LIB_DIR)/,fakeram7_256x256.lib fakeram7_256x32.lib \
	fakeram7_256x34.lib fakeram_512x8.lib fakeregfile_128x64.lib $(if $(BUILD_FP16),fakeram_256x128.lib))

# Units whose ports tb_gate_rsu reads. The hit units stay modules through SYNTH_KEEP_MODULES
# and the others by the platform's minimum keep size, and the mapping step stops if one is
# missing.
GATE_PROBE_UNITS = ingest keygen batch dispatch hit_gather hit_drain

GATE_SIM_DIR := $(GATE_DIR)/sim
GATE_SIM_BIN := $(GATE_SIM_DIR)/Vtb_top
GATE_FLAT := $(GATE_DIR)/ath_rsu_gates.v
GATE_RESET_DIR := $(GATE_DIR)/reset
GATE_FLAT_KEY := $(GATE_DIR)/flatten.key
GATE_WRAPPER_KEY := $(GATE_DIR)/wrapper.key

# Verilator runs the netlist as plain gates, not on the PDK's cell models. Their UDP
# flip-flops race in Verilator, so some flip-flops take the value that their D input gets at
# the same edge, and they took an hour to build. The tests are short, so the C++ is compiled
# without optimization.
GATE_SIM_FLAGS = $(SIM_FLAGS) -CFLAGS -O0 $(if $(BUILD_FP16),-GPAYLOAD_FP16=1)

.PHONY: gate-flow-home gate-sim gate-reset

gate-flow-home:
	@test -n "$(FLOW_HOME)" && test -d "$(FLOW_HOME)" || { echo "gate: FLOW_HOME is not set"; exit 1; }

# The flow's synthesis step only, which redoes itself when the RTL has changed. A netlist
# given in GATE_NETLIST is taken as it is.
$(GATE_SYN_NETLIST): $(shell cat $(RTL_F)) $(GATE_KEEP_CONFIG) | gate-flow-home
	$(SYNTH_FLOW) $(if $(GATE_KEEP_ON),FLOW_VARIANT=$(GATE_VARIANT) DESIGN_CONFIG=$(CURDIR)/$(GATE_KEEP_CONFIG)) synth

# Content keys of the netlist and of the wrapper. A time stamp alone would take an older
# netlist or wrapper given by path for the one already built. Each key file is rewritten only
# when its content changes, and its recipe also runs under make -n, so that make -n shows only
# the steps that a real run would take.
$(GATE_FLAT_KEY): $(GATE_NETLIST) FORCE
	+@mkdir -p $(GATE_DIR) && \
	{ sha256sum < $(GATE_NETLIST) && echo $(GATE_PROBE_UNITS); } > $@.new && \
	{ cmp -s $@.new $@ && rm $@.new || mv $@.new $@; }

$(GATE_WRAPPER_KEY): FORCE
	+@mkdir -p $(GATE_DIR) && sha256sum < $(GATE_WRAPPER) > $@.new && \
	{ cmp -s $@.new $@ && rm $@.new || mv $@.new $@; }

# The netlist in the Liberty functions of its cells. Every cell becomes the same Boolean
# function and every DFFHQx4 a rising-edge flip-flop. The modules of the netlist stay, so the
# wrapper can read the probe units' ports.
$(GATE_FLAT): $(GATE_NETLIST) $(GATE_FLAT_KEY) | gate-flow-home
	@mkdir -p $(GATE_DIR)
	@start=$$(date +%s); \
	yosys -q -l $(GATE_DIR)/flatten.log -p "read_liberty -overwrite -ignore_miss_func $(GATE_LIBS); \
		read_liberty -lib $(GATE_RAM_LIBS); read_verilog $(GATE_NETLIST); hierarchy -top ath_rsu; \
		$(foreach unit,$(GATE_PROBE_UNITS),select -assert-count 1 ath_rsu/c:u_$(unit);) \
		setattr -mod -set keep_hierarchy 1 ath_*; flatten -noscopeinfo; opt_clean -purge; stat; \
		write_verilog -noattr $@.new" \
		> /dev/null || { tail -20 $(GATE_DIR)/flatten.log; exit 1; }; \
	mv $@.new $@; \
	echo "gate: mapped $(GATE_NETLIST) to cell functions in $$(( $$(date +%s) - start )) s"

# Verilator: the top-level testbench around the netlist, with the observation points read at
# the probe units' ports
$(GATE_SIM_BIN): $(GATE_FLAT) $(GATE_WRAPPER) $(GATE_WRAPPER_KEY) \
		$(wildcard dv/top/*.sv dv/top/*.svh dv/top/tb.f) syn/fakeram_models.v | gate-flow-home
	@mkdir -p $(GATE_SIM_DIR)
	@echo "gate-sim: building $(GATE_SIM_BIN) from $(GATE_FLAT)"
	@start=$$(date +%s); \
	$(VERILATOR) $(GATE_SIM_FLAGS) --timescale 1ps/1ps -Wno-TIMESCALEMOD -DGATE_LEVEL \
		--Mdir $(GATE_SIM_DIR) --top-module tb_top rtl/ath_pkg.sv $(GATE_FLAT) syn/fakeram_models.v \
		-f dv/top/tb.f $(GATE_WRAPPER) -o Vtb_top \
		> $(GATE_SIM_DIR)/build.log 2>&1 || { tail -40 $(GATE_SIM_DIR)/build.log; exit 1; }; \
	echo "gate-sim: build took $$(( $$(date +%s) - start )) s"

# GATE_TEST can name several tests, which run one after another on the same build. FP16 runs
# have the output backpressure of the FP16 subset, except the targets.
gate-sim: $(GATE_SIM_BIN)
	@failed=0; \
	for test in $(GATE_TEST); do \
		start=$$(date +%s); \
		ready=; \
		if [ -n "$(BUILD_FP16)" ] && [[ " $(TOP_FP16_TARGETS) " != *" $$test "* ]]; then \
			ready=+pkt_ready_percent=$(TOP_FP16_READY); \
		fi; \
		$(GATE_SIM_BIN) $(RUN_FLAGS) $$ready +test=$$test 2>&1 | tee $(GATE_SIM_DIR)/$$test.log; \
		status=$${PIPESTATUS[0]}; \
		echo "gate-sim: $$test took $$(( $$(date +%s) - start )) s"; \
		if [ $$status -ne 0 ] || ! grep -q "^PASS $$test$$" $(GATE_SIM_DIR)/$$test.log; then \
			echo "FAIL $$test (netlist)"; failed=$$((failed + 1)); \
		fi; \
	done; \
	echo "gate-sim: $$failed of $(words $(GATE_TEST)) failed on seed $(SEED)$(if $(BUILD_FP16), (FP16 build))"; \
	test $$failed -eq 0

# Icarus: four-state reset from X with no initial values, on the PDK's cell models. Specify
# blocks are dropped, so the flip-flop models see their own clock and data in place of the
# delayed copies.
# A block input that the testbench leaves unconnected floats, and its X enters the units once
# reset is released. The build stops on Icarus's warning for it, so that such an X is not taken
# for a reset fault of the netlist.
gate-reset: $(GATE_NETLIST) dv/gate/tb_gate_reset.sv | gate-flow-home
	@mkdir -p $(GATE_RESET_DIR)
	@start=$$(date +%s); \
	iverilog -g2012 -gno-specify -Wportbind -s tb_gate_reset \
		-Ptb_gate_reset.PAYLOAD_FP16=$(if $(BUILD_FP16),1,0) -o $(GATE_RESET_DIR)/tb_gate_reset.vvp \
		rtl/ath_pkg.sv $(GATE_NETLIST) $(GATE_MODELS) dv/gate/tb_gate_reset.sv \
		> $(GATE_RESET_DIR)/build.log 2>&1 || { tail -40 $(GATE_RESET_DIR)/build.log; exit 1; }; \
	if grep 'dangling input port' $(GATE_RESET_DIR)/build.log; then \
		echo "gate-reset: an input of the block is not connected"; exit 1; fi; \
	vvp -n $(GATE_RESET_DIR)/tb_gate_reset.vvp 2>&1 | tee $(GATE_RESET_DIR)/run.log; \
	status=$${PIPESTATUS[0]}; \
	echo "gate-reset: took $$(( $$(date +%s) - start )) s"; \
	grep -q "^PASS gate_reset" $(GATE_RESET_DIR)/run.log && exit $$status; exit 1
