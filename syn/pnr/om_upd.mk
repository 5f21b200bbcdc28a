# The queue's register files have their pins on M4 a spacing away from their
# own supply straps. Vias dropped into or just behind those pins left over 500
# router violations, so the macros are moved off the M5 tracks and M5 is
# blocked behind their pins.
export POST_MACRO_PLACE_TCL = $(LAYOUT_DIR)/macro_pin_tracks.tcl
export POST_PDN_TCL = $(LAYOUT_DIR)/macro_pin_keepout.tcl
