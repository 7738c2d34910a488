export DESIGN_NAME = ckb_iob_x4
export DESIGN_NICKNAME = x4

include $(PNR_ROOT)/syn/pnr/common.mk

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
