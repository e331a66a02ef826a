# flow settings of single layout runs, added to those of config.mk

# the 1-bit shifter's nine mux levels cross up to 256 lanes, and at 40 % its detailed routing
# still had 1,539 violations after three passes, so it gets a larger core
dlp_shift_WIDTH1_SETTINGS := CORE_UTILIZATION=25 PLACE_DENSITY=0.50
