# Synthesis and layout settings shared by make synth and make pnr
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

# Layout plan. A job is a module, or MODULE:PARAMETER=VALUE:.. with the values of its instance.
# A unit of up to PNR_CELL_LIMIT cells is laid out whole. A larger unit is laid out as its
# sub-modules at full size (PNR_PARTS_<unit>), and its own logic between them at a reduced size
# (PNR_REDUCED_<unit>) where a parameter sizes it. A split unit with no reduced job is reported as
# not laid out. The top itself holds only wiring between the units.
PNR_CELL_LIMIT := 40000

PNR_WHOLE := lcw_rot lcw_align lcw_ctrl lcw_regs lcw_pack

PNR_SPLIT := lcw_lower lcw_chyp lcw_chyp_list lcw_chyp_redetect lcw_llr lcw_llr_comb lcw_top lcw_qr

# Reduced jobs take a split unit's own logic at a smaller size set by its parameter, whose
# default is the full size: the lane count of the lower and top stages and of the list trees,
# and the flip count of the redetection banks. lcw_llr_comb has no size parameter yet (VAL_N,
# the PAM values per dimension, also in lcw_llr_min, would serve). lcw_chyp, lcw_llr and lcw_qr
# stay far over the limit even with their sub-modules reduced, so their own logic has to move
# into sub-modules of its own before it can be laid out.
PNR_REDUCED_lcw_lower := lcw_lower:LANES=2
PNR_REDUCED_lcw_top := lcw_top:LANES=2
PNR_REDUCED_lcw_chyp_list := lcw_chyp_list:LANES=4
PNR_REDUCED_lcw_chyp_redetect := lcw_chyp_redetect:FLIPS=2

PNR_PARTS_lcw_lower := lcw_lane_pos lcw_sb_fifo:DEPTH=4
PNR_PARTS_lcw_chyp := lcw_chyp_list lcw_lane_pos lcw_chyp_flip lcw_chyp_redetect \
  lcw_chyp_group:TREE_POS_N=4 lcw_chyp_group:TREE_POS_N=1 lcw_chyp_decide \
  lcw_chyp_delay:WIDTH=922:SRC_END=5:DST=42:WINDOW=1 \
  lcw_chyp_delay:WIDTH=896:SRC_END=44:DST=54:WINDOW=3
PNR_PARTS_lcw_chyp_list :=
PNR_PARTS_lcw_chyp_redetect := lcw_lane_pos lcw_chyp_delay:WIDTH=536:SRC_END=22:DST=38:WINDOW=1
PNR_PARTS_lcw_llr := lcw_llr_comb lcw_llr_scale:LANES=11 lcw_llr_scale:LANES=8
PNR_PARTS_lcw_llr_comb := lcw_llr_min
PNR_PARTS_lcw_top := lcw_top_rank lcw_top_slot_map lcw_sb_fifo:DEPTH=4
PNR_PARTS_lcw_qr := lcw_qr_scale lcw_qr_pivot:STEP=0 lcw_qr_pivot:STEP=1 lcw_qr_pivot:STEP=2 \
  lcw_qr_pivot:STEP=3 lcw_qr_proj:LAST=0 lcw_qr_proj:LAST=1

# Run order: the detection datapath first, then the units taken whole
pnr_leaves = $(foreach part,$(PNR_PARTS_$(1)),$(if $(filter $(part),$(PNR_SPLIT)),,$(part)))
pnr_unique = $(if $(1),$(firstword $(1)) $(call pnr_unique,$(filter-out $(firstword $(1)),$(1))))
PNR_PLAN := $(call pnr_unique,$(foreach unit,$(PNR_SPLIT),$(call pnr_leaves,$(unit)) \
  $(PNR_REDUCED_$(unit))) $(PNR_WHOLE))

# How each job stands for the design, and the units whose own logic is not laid out
pnr_how = $(if $(filter $(1),$(PNR_WHOLE)),whole,$(strip \
  $(foreach unit,$(PNR_SPLIT),$(if $(filter $(1),$(PNR_PARTS_$(unit))),part:$(unit)) \
  $(if $(filter $(1),$(PNR_REDUCED_$(unit))),reduced:$(unit)))))
PNR_MISSES := $(foreach unit,$(PNR_SPLIT),$(if $(PNR_REDUCED_$(unit)),,$(unit)))
