# Units of the design for unit-by-unit synthesis and layout: the file list of
# each and the build parameters that it takes from the top

UNITS := bl_csr_pm bl_encap_pace bl_gmp_ctl bl_gmp_map bl_stripe bl_resize \
	bl_rx_align bl_deskew bl_reasm bl_gmp_demap bl_rate_rec bl_decap bl_tod

UNIT_DIR_bl_csr_pm := ctrl
UNIT_DIR_bl_resize := ctrl
UNIT_DIR_bl_encap_pace := tx
UNIT_DIR_bl_gmp_ctl := tx
UNIT_DIR_bl_gmp_map := tx
UNIT_DIR_bl_stripe := tx
UNIT_DIR_bl_rx_align := rx
UNIT_DIR_bl_deskew := rx
UNIT_DIR_bl_reasm := rx
UNIT_DIR_bl_gmp_demap := rx
UNIT_DIR_bl_rate_rec := rx
UNIT_DIR_bl_decap := rx
UNIT_DIR_bl_tod := tod

UNIT_PARAMS_bl_csr_pm := NUM_PATHS MAX_SLOTS
UNIT_PARAMS_bl_resize := NUM_PATHS MAX_SLOTS
UNIT_PARAMS_bl_encap_pace := MAX_SLOTS
UNIT_PARAMS_bl_gmp_ctl := NUM_PATHS FRAME_WORDS
UNIT_PARAMS_bl_gmp_map := NUM_PATHS FRAME_WORDS
UNIT_PARAMS_bl_stripe := NUM_PATHS FRAME_WORDS
UNIT_PARAMS_bl_rx_align := FRAME_WORDS
UNIT_PARAMS_bl_deskew := NUM_PATHS FRAME_WORDS DESKEW_WORDS
UNIT_PARAMS_bl_reasm := NUM_PATHS FRAME_WORDS
UNIT_PARAMS_bl_gmp_demap := NUM_PATHS FRAME_WORDS
UNIT_PARAMS_bl_rate_rec := FRAME_WORDS
UNIT_PARAMS_bl_decap :=
UNIT_PARAMS_bl_tod := NUM_PATHS

# Sources of one unit, as simulator words
unit_files = rtl/bl_pkg.sv -f rtl/common/common.f -f rtl/$(UNIT_DIR_$(1))/$(1).f
