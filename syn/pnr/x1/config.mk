export DESIGN_NAME = ckb_iob_x1
export DESIGN_NICKNAME = x1

include $(PNR_ROOT)/syn/pnr/common.mk

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60
