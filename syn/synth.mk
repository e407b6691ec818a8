# Layout flow targets (OpenROAD-flow-scripts in $FLOW_HOME, ASAP7)

SYN_BUILD ?= $(BUILD)/syn

# Units through layout, each as UNIT:SIZE, longest first. Every unit runs
# at full size except mtoe_tx_spec, which is past 40,000 cells and runs at
# 8 sessions and 256 pages.
PNR_UNITS ?= rx_tcp:full rtx_buf:full tx_frame:full tx_spec:small \
             rx_lookup:full rx_deliver:full timers:full tx_arb:full \
             rx_parse:full regs:full exc:full stats:full tx_tmpl:full \
             conn_mgr:full
UNIT      ?=
SIZE      ?= full

# Layouts run PNR_JOBS at a time with PNR_CORES threads each. One at a
# time is the default, because the detailed route of one of the larger
# units takes 12 to 15 GB, and two of them at once overflow 24 GB.
PNR_JOBS  ?= 1
PNR_CORES ?= 4

.PHONY: synth pnr pnr-report gate

# Full size, one module per unit, timed before placement
synth:
	syn/synth.sh full $(SYN_BUILD)

# Layout of every unit in PNR_UNITS, or of UNIT alone at SIZE. Each unit's
# own output goes to SYN_BUILD/UNIT_SIZE.out, and the table at the end
# fails on any unit that did not pass.
ifeq ($(UNIT),)
pnr:
	@mkdir -p $(SYN_BUILD); status=0; \
	printf '%s\n' $(PNR_UNITS) | xargs -P $(PNR_JOBS) -I@ sh -c \
	  'entry=@; out=$(SYN_BUILD)/$$(echo $$entry | tr : _).out; \
	   NUM_CORES=$(PNR_CORES) syn/pnr.sh $${entry%%:*} $${entry##*:} $(SYN_BUILD) > $$out 2>&1; \
	   rc=$$?; echo "$$entry exit $$rc, output in $$out"; exit $$rc' || status=1; \
	syn/pnr_table.py $(foreach entry,$(PNR_UNITS),$(SYN_BUILD)/$(subst :,_,$(entry))) && [ $$status -eq 0 ]
else
pnr:
	NUM_CORES=$(PNR_CORES) syn/pnr.sh $(UNIT) $(SIZE) $(SYN_BUILD)
endif

# Table of the layout results already in SYN_BUILD
pnr-report:
	syn/pnr_table.py $(foreach entry,$(PNR_UNITS),$(SYN_BUILD)/$(subst :,_,$(entry)))

# Gate-level check of the make synth netlist, outside CI
gate:
	JOBS=$(JOBS) syn/gate.sh full $(SYN_BUILD)
