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

// -----------------------------------------------------------------------------
// Motion corrector leaves: bits dropped on purpose
// -----------------------------------------------------------------------------
// In square mode the second operand repeats the first and is not read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_motion_mul.v" -match "*'mul_b'*"
// Newton products keep the bits of their Q1.31 or Q2.30 quotient.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_motion_recip.v" -match "*'check'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_motion_recip.v" -match "*'scale'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_motion_sqrt.v" -match "*'square'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_motion_sqrt.v" -match "*'norm'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_motion_sqrt.v" -match "*'scale'*"
// The last Newton step passes a mantissa that nothing reads.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_motion_recip.v" -match "*'m_chain'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_motion_sqrt.v" -match "*'m_chain'*"
// Only the even part of the leading one sets the shift, and the normalized
// mantissa is the low 32 bits of the shifted value.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_motion_sqrt.v" -match "*'p_s1'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_motion_sqrt.v" -match "*'value_shifted'*"
// The root keeps the bits below its width, which the input width bounds.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_motion_sqrt.v" -match "*'root_shifted'*"

// -----------------------------------------------------------------------------
// Motion corrector endpoint unit
// -----------------------------------------------------------------------------
// Rotation leaves a residual angle that nothing reads.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_motion_endpoint.v" -match "*'rot_z_s26'*"
// Positions keep 29 bits of the rounded CORDIC value, the transform 29 bits
// of its row sum, and L^2 53 bits of the square sum, which the geometry limits
// bound.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_motion_endpoint.v" -match "*'round_x'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_motion_endpoint.v" -match "*'round_y'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_motion_endpoint.v" -match "*'sum'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_motion_endpoint.v" -match "*'end_length_sq_s30'*"
// The angle sum keeps its low 32 bits, a turn, and the start radius its
// bits above the rounding.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_motion_endpoint.v" -match "*'phi_sum_s2'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_motion_endpoint.v" -match "*'end_radius_prod'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_motion_endpoint.v" -match "*'z_sum_s3'*"

// -----------------------------------------------------------------------------
// Motion corrector intersect unit
// -----------------------------------------------------------------------------
// a, h, c and cF keep their Q21.8 bits above the rounding, which the pose
// norm check bounds.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_motion_intersect.v" -match "*'int_a_sum_s33'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_motion_intersect.v" -match "*'int_h_sum_s33'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_motion_intersect.v" -match "*'int_c_sum_s33'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_motion_intersect.v" -match "*'int_cf_sum_s33'*"
// Quotients, endpoints and the length shift saturate from the bits that an
// event that is not a MISS can set.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_motion_intersect.v" -match "*'int_v_shifted'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_motion_intersect.v" -match "*'int_w_shifted'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_motion_intersect.v" -match "*'shifted'*"

// -----------------------------------------------------------------------------
// Motion corrector rebin unit
// -----------------------------------------------------------------------------
// Vectoring leaves the scaled radius and a residual that nothing reads.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_motion_rebin.v" -match "*'x_s87'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_motion_rebin.v" -match "*'y_s87'*"
// Index, ring and bin sums keep the bits above their rounding.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_motion_rebin.v" -match "*'index_sum_s89'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_motion_rebin.v" -match "*'reb_ring1_sum_s64'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_motion_rebin.v" -match "*'reb_ring2_sum_s64'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ao_motion_rebin.v" -match "*'reb_bin_sum_s64'*"
