OLM_HARD_BLOCKS = olm_cmul3 olm_apply_tree olm_inv_lane olm_apply_scale_lane

# A block keeps M6 and up free for its parent, which reaches the block's M5 stripes from M6.
ifneq ($(filter $(DESIGN_NAME),$(OLM_HARD_BLOCKS)),)
  export PDN_TCL           = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
  export MAX_ROUTING_LAYER = M5
endif

# parameter sets of the blocks, one variant each
ifeq ($(DESIGN_NAME)-$(FLOW_VARIANT),olm_cmul3-coef)
  export VERILOG_TOP_PARAMS = AW 32 BW 16
else ifeq ($(DESIGN_NAME)-$(FLOW_VARIANT),olm_apply_tree-ul)
  export VERILOG_TOP_PARAMS = N 32 IW 33
else ifeq ($(DESIGN_NAME)-$(FLOW_VARIANT),olm_apply_tree-dl)
  export VERILOG_TOP_PARAMS = N 16 IW 33
else ifeq ($(DESIGN_NAME)-$(FLOW_VARIANT),olm_apply_tree-ul_reduced)
  export VERILOG_TOP_PARAMS = N 4 IW 33
else ifeq ($(DESIGN_NAME)-$(FLOW_VARIANT),olm_apply_scale_lane-dl)
  export VERILOG_TOP_PARAMS = IN_W 37
endif

# blocks of each parent, as block:variant
OLM_BLOCKS_olm_gram-reduced     = olm_cmul3:base
OLM_BLOCKS_olm_ulapply-reduced  = olm_cmul3:base
OLM_BLOCKS_olm_dlapply-reduced  = olm_cmul3:base
OLM_BLOCKS_olm_inv-reduced      = olm_inv_lane:base
OLM_BLOCKS_olm_wform-reduced    = olm_cmul3:coef
OLM_BLOCKS ?= $(OLM_BLOCKS_$(DESIGN_NAME)-$(FLOW_VARIANT))

olm_block_dir = $(OLM_ROOT)/build/pnr/$(1)/results/asap7/$(1)/$(2)
olm_blocks    = $(foreach block,$(OLM_BLOCKS),$(call $(1),$(word 1,$(subst :, ,$(block))),$(word 2,$(subst :, ,$(block)))))
olm_block_lef = $(call olm_block_dir,$(1),$(2))/$(1).lef
olm_block_wc  = $(call olm_block_dir,$(1),$(2))/$(1)_WC.lib
olm_block_bc  = $(call olm_block_dir,$(1),$(2))/$(1)_BC.lib
olm_block_gds = $(call olm_block_dir,$(1),$(2))/6_final.gds

OLM_BLOCK_LEFS    = $(call olm_blocks,olm_block_lef)
OLM_BLOCK_WC_LIBS = $(call olm_blocks,olm_block_wc)
OLM_BLOCK_BC_LIBS = $(call olm_blocks,olm_block_bc)
OLM_BLOCK_GDS     = $(call olm_blocks,olm_block_gds)

# A block's Liberty view is kept out of ADDITIONAL_LIBS, because the flow would then have slang
# black-box the block with its parameters, which the view does not declare. The block is
# elaborated instead and emptied by syn/module_names.tcl, and only the timing steps read it.
export OLM_BLOCK_NAMES = $(foreach block,$(OLM_BLOCKS),$(word 1,$(subst :, ,$(block))))

ifneq ($(strip $(OLM_BLOCKS)),)
  export PDN_TCL = $(OLM_ROOT)/syn/pdn_blocks.tcl
endif
