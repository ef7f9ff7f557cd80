// ============================================================================
// syn/verilator_waivers.vlt : lint waivers, each with its reason
// ============================================================================
`verilator_config

// Each waiver names one rule and one file or signal, with its reason above it.

// ----------------------------------------------------------------------------
// Shapes without instances
// ----------------------------------------------------------------------------
// The ports of a shape with no instance keep one slot so that the port list
// stays legal, and the top level never reads their inputs.
lint_off -rule UNUSEDSIGNAL -file "*smb_top.v" -match "Signal is not used: 's_func_c_*'"
lint_off -rule UNUSEDSIGNAL -file "*smb_top.v" -match "Signal is not used: 'm_mem_c_rdata'"
lint_off -rule UNUSEDSIGNAL -file "*smb_top.v" -match "Signal is not used: 's_func_d_*'"
lint_off -rule UNUSEDSIGNAL -file "*smb_top.v" -match "Signal is not used: 'm_mem_d_rdata'"

// The lane buses of a shape without collars feed only the log's read flags,
// and the controllers drive them to zero.
lint_off -rule UNUSEDSIGNAL -file "*smb_top.v" -match "Signal is not used: 'lane_c_*'"
lint_off -rule UNUSEDSIGNAL -file "*smb_top.v" -match "Signal is not used: 'lane_d_addr'"
lint_off -rule UNUSEDSIGNAL -file "*smb_top.v" -match "Signal is not used: 'lane_d_mgn_*'"

// A controller reads the topology entry of a shape only in that shape's lane.
lint_off -rule UNUSEDSIGNAL -file "*smb_controller.v" -match "Bits of signal are not used: 'cfg_topo'*"

// The fail tree has no instance slot for a shape without instances.
lint_off -rule UNUSEDSIGNAL -file "*smb_fail_tree.v" -match "Signal is not used: 'fail_vec_c'"
lint_off -rule UNUSEDSIGNAL -file "*smb_fail_tree.v" -match "Signal is not used: 'fail_vec_d'"
lint_off -rule UNUSEDSIGNAL -file "*smb_fail_tree.v" -match "Signal is not used: 'tag_c_*'"
lint_off -rule UNUSEDSIGNAL -file "*smb_fail_tree.v" -match "Signal is not used: 'sig_step'"
lint_off -rule UNUSEDSIGNAL -file "*smb_margin_fail.v" -match "Signal is not used: 'tag_c_step'"
lint_off -rule UNUSEDSIGNAL -file "*smb_margin_fail.v" -match "Signal is not used: 'sig_step'"

// ----------------------------------------------------------------------------
// Fewer than three controllers
// ----------------------------------------------------------------------------
// Controller fields keep two bits in every register and tag. GROUP_CFG
// refuses a controller that is not built, so a select reads only the bits
// that address a built one.
lint_off -rule UNUSEDSIGNAL -file "*smb_lane_select.v" -match "Bits of signal are not used: 'ctrl_sel'*"
lint_off -rule UNUSEDSIGNAL -file "*smb_collar_rom.v" -match "Bits of signal are not used: 'ctrl_sel'*"
lint_off -rule UNUSEDSIGNAL -file "*smb_rom_misr.v" -match "Bits of signal are not used: 'ctrl_sel'*"
lint_off -rule UNUSEDSIGNAL -file "*smb_margin_pin.v" -match "Bits of signal are not used: 'ctrl_sel'*"

// The step-fail bits of a ROM take the step of its signature compare, so
// the controller select of a ROM is not read there either.
lint_off -rule UNUSEDSIGNAL -file "*smb_margin_fail.v" -match "Bits of signal are not used: 'inst_ctrl_sel'*"

// ----------------------------------------------------------------------------
// Checkers
// ----------------------------------------------------------------------------
// The top checker takes each controller's STATUS and reads only its group.
lint_off -rule UNUSEDSIGNAL -file "*smb_top_checker.sv" -match "Bits of signal are not used: 'ctrl_status'*"

// The pin activity of a shape without instances is a slot with no instance.
lint_off -rule UNUSEDSIGNAL -file "*smb_top_checker.sv" -match "Signal is not used: 'pin_active_c'"
lint_off -rule UNUSEDSIGNAL -file "*smb_top_checker.sv" -match "Signal is not used: 'pin_active_d'"
