# Tangara-ROC aggregator flow configuration

# Take every setting of the instance units
include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# Read the aggregator sources
# tgr_agg is a block of tgr_quad and not of tgr_top, so it reads its own
# file list. It instantiates no RAM wrapper, and the macro models are left
# out.
export VERILOG_FILES = $(addprefix $(REPO_ROOT)/,$(filter %.sv,$(shell cat $(REPO_ROOT)/rtl/tgr_agg.f)))
