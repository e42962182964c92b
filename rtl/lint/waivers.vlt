// =============================================================================
// waivers.vlt : lint waivers, each with its reason
// =============================================================================
`verilator_config

// -----------------------------------------------------------------------------
// LOR setup: bits dropped on purpose
// -----------------------------------------------------------------------------
// Table words carry 26 coordinate bits of the 32-bit register word.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_setup.v" -match "*'reg_tbl_data'*"
// The K products are never zero, so their zero flags are left open.
lint_off -rule PINCONNECTEMPTY -file "*rtl/ao_setup_recip.v" -match "*'fm_zero'*"
// A TOF bin times the bin width fits in 34 bits, and bit 34 repeats the sign.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_setup_axis.v" -match "*'tof_product_s4'*"
// The record keeps 27 slope bits of each shifted product.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_setup_clip.v" -match "*'sv_scaled'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_setup_clip.v" -match "*'sw_scaled'*"
// Bits below the length table index only carry into it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_setup_length.v" -match "*'sq_total'*"
// Interpolation steps keep the bits above the 9 fraction bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_setup_length.v" -match "*'len_step'*"
// The TOF center and half-width keep bits 16 and up of their products.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_setup_window.v" -match "*'ci_prod_s30'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_setup_window.v" -match "*'hw_total'*"
// Start positions keep 36 bits, and the TOF distance 38 bits, of the shifted products.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_setup_record.v" -match "*'pv_offset'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_setup_record.v" -match "*'pw_offset'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_setup_record.v" -match "*'s0_value'*"
// The TOF argument and step keep bits 16 and up of their products.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_setup_record.v" -match "*'targ_total'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_setup_record.v" -match "*'tstep_wide'*"

// -----------------------------------------------------------------------------
// Reciprocal: bits dropped on purpose
// -----------------------------------------------------------------------------
// The Newton sums keep only their quotient bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_recip.v" -match "*'check_sum'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_recip.v" -match "*'scale_sum'*"
// The lowest estimate bit falls off the mantissa.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_recip.v" -match "*'est_shifted'*"

// -----------------------------------------------------------------------------
// Sorter merge node: leaf-only inputs
// -----------------------------------------------------------------------------
// Only leaf nodes judge late heads, so inner nodes leave the quiet marks and
// the head keys unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_sorter_merge_node.v" -match "*'side_mark'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_sorter_merge_node.v" -match "*'nd_head_key'*"
// A key takes the time and input index of an element and leaves the rest.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_sorter_merge_node.v" -match "*'elem'*"

// -----------------------------------------------------------------------------
// Sorter shared header
// -----------------------------------------------------------------------------
// The top includes the shared header, of which it reads a few constants.
lint_off -rule UNUSEDPARAM -file "*rtl/ao_sorter.v"

// -----------------------------------------------------------------------------
// Motion corrector pose matrix: bits dropped on purpose
// -----------------------------------------------------------------------------
// Each element keeps bits 45:20 of its rounded Q.44 value, the Q1.24 result.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_motion_pose_matrix.v" -match "*'exact'*"
