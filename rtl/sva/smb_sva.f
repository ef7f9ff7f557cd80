rtl/sva/smb_apb_checker.sv
rtl/sva/smb_arbiter_checker.sv
rtl/sva/smb_collar_checker.sv
rtl/sva/smb_controller_checker.sv
rtl/sva/smb_csr_checker.sv
rtl/sva/smb_fuse_checker.sv
rtl/sva/smb_log_checker.sv
rtl/sva/smb_ra_checker.sv
rtl/sva/smb_scheduler_checker.sv
rtl/sva/smb_tap_checker.sv
rtl/sva/smb_top_checker.sv
rtl/sva/smb_cover.sv
rtl/sva/smb_two_port_checker.sv
rtl/sva/smb_lane_ecc_checker.sv
rtl/sva/smb_link_checker.sv
rtl/sva/smb_lock_checker.sv
rtl/sva/smb_margin_checker.sv
