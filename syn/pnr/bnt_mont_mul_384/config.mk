include $(dir $(DESIGN_CONFIG))../asap7.mk

export DESIGN_NAME = bnt_mont_mul
export DESIGN_NICKNAME = bnt_mont_mul_384
export SDC_FILE = $(dir $(DESIGN_CONFIG))../../bnt_mont_mul_384.sdc

# the point adder's multiplier, BLS12-381 base field, latency MSM_MUL_LATENCY of bnt_msm_pkg
export VERILOG_TOP_PARAMS = FIELD_W 384 \
  MODULUS 384'h1a0111ea397fe69a4b1ba7b6434bacd764774b84f38512bf6730d2a0f6b0f6241eabfffeb153ffffb9feffffffffaaab \
  LATENCY 40

export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.6

# Hold is repaired to 20 ps rather than to zero, because routing and extraction take a few
# picoseconds from ends that the repair after global routing leaves just meeting hold.
export HOLD_SLACK_MARGIN = 20
