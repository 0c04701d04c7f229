# Synthesis and layout settings shared by make synth, make pnr and the mutant proofs
# The flow's own location, where the environment does not give it
FLOW_HOME ?= /opt/orfs/flow
ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR := $(ASAP7_DIR)/lib/NLDM

# Slow corner (SS, 0.63 V, 100 C), regular threshold voltage, macros last
SYN_LIBS := $(addprefix $(ASAP7_LIB_DIR)/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  fakeram7_64x256.lib \
  fakeregfile_64x64.lib)

# The platform's own list: the smallest cells crowd the routing, and scan and clock-gate cells
# are not for general logic
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYN_DEFINES := LCW_ASAP7_CELLS
SYN_SDC := syn/lcw_top_mimo.sdc
PNR_CONFIG := syn/config.mk

# Units taken one by one until the top is listed, in data-flow order
SYN_UNITS := lcw_regs lcw_ctrl lcw_align lcw_qr lcw_rot lcw_lane_pos lcw_top lcw_lower lcw_chyp \
  lcw_llr lcw_pack

# Layout plan: every unit of the top whole, at full size. A job is a module, or
# MODULE:PARAMETER=VALUE:.. with the values of its instance. The three lower stages are separate
# jobs, because STAGE sets the tree position that each one slices and its gating rule, so their
# netlists differ in their constants and cell counts. The controller's LLR tap is OFS_LLR - 1 in
# lcw_top_mimo, and the report fails if the plan's value falls out of step with it.
# The largest jobs come first, so that runs in parallel (PNR_PARALLEL) end close together.
PNR_PLAN := lcw_chyp lcw_qr lcw_llr lcw_lower:STAGE=1 lcw_lower:STAGE=2 lcw_lower:STAGE=3 lcw_top \
  lcw_rot lcw_align lcw_pack lcw_ctrl:TAP_LLR=116 lcw_regs

# The whole block, outside the plan, for make pnr-block
PNR_BLOCK := lcw_top_mimo
