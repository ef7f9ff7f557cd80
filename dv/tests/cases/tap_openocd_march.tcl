# ============================================================================
# tap_openocd_march.tcl : March C+ through MBIST_ACCESS from OpenOCD
# ============================================================================
# The caller sets smb_port, smb_idcode, smb_inst, smb_topo_a and
# smb_expect_fail with -c before this file. The script prints SMB PASS and
# exits with status 0, or prints SMB FAIL and exits with status 1.

# ----------------------------------------------------------------------------
# Adapter and chain
# ----------------------------------------------------------------------------
gdb_port disabled
tcl_port disabled
telnet_port disabled

adapter driver remote_bitbang
remote_bitbang host 127.0.0.1
remote_bitbang port $smb_port
reset_config none

jtag newtap smb tap -irlen 5 -ircapture 0x01 -irmask 0x1f -expected-id $smb_idcode

init

# ----------------------------------------------------------------------------
# Registers and TAP codes
# ----------------------------------------------------------------------------
set IR_IDCODE      0x01
set IR_ACCESS      0x08
set IR_STATUS      0x09

set ST_IDLE        0
set ST_DONE        1
set ST_BUSY        2
set ST_OVERRUN     4

set REG_CMD        0x0004
set REG_STATUS     0x000C
set REG_GROUP_EN   0x0018
set REG_INST_FAIL  0x0030
set REG_GROUP_CFG  0x0040
set REG_INST_CFG   0x0080
set REG_TOPO       0x0400

set STATUS_BUSY    0x1
set STATUS_DONE    0x2
set STATUS_FAIL    0x4

# ----------------------------------------------------------------------------
# Access register
# ----------------------------------------------------------------------------
proc fail {message} {
    echo "SMB FAIL: $message"
    shutdown error
    error $message
}

# One 50-bit scan as a 32-bit and an 18-bit field. Returns the captured
# state, error bit, read data and bits 49:36.
proc access_scan {ir valid write addr data} {
    set low [expr {($valid & 1) | (($write & 1) << 1) | (($addr & 0xFFFF) << 2) | (($data & 0x3FFF) << 18)}]
    set high [expr {($data >> 14) & 0x3FFFF}]
    irscan smb.tap $ir
    set fields [drscan smb.tap 32 [format 0x%08x $low] 18 [format 0x%05x $high]]
    set low [expr 0x[lindex $fields 0]]
    set high [expr 0x[lindex $fields 1]]
    set state [expr {$low & 7}]
    set err [expr {($low >> 3) & 1}]
    set rdata [expr {(($low >> 4) | (($high & 0xF) << 28)) & 0xFFFFFFFF}]
    return [list $state $err $rdata [expr {$high >> 4}]]
}

# launch, then poll with VALID clear until the response is done
proc tap_access {ir write addr data} {
    set r [access_scan $ir 1 $write $addr $data]
    if {[lindex $r 0] != $::ST_IDLE} {
        fail [format "launch at 0x%04x captured state %d" $addr [lindex $r 0]]
    }
    for {set k 0} {$k < 64} {incr k} {
        runtest 8
        set r [access_scan $ir 0 0 0 0]
        set state [lindex $r 0]
        if {$state != $::ST_BUSY && $state != $::ST_OVERRUN} {
            if {$state != $::ST_DONE} {
                fail [format "access at 0x%04x ended in state %d" $addr $state]
            }
            if {[lindex $r 3] != 0} {
                fail [format "response bits 49:36 are 0x%x" [lindex $r 3]]
            }
            return $r
        }
    }
    fail [format "access at 0x%04x still busy after 64 polls" $addr]
}

proc reg_write {addr data} {
    set r [tap_access $::IR_ACCESS 1 $addr $data]
    if {[lindex $r 1] != 0} {
        fail [format "write of 0x%08x to 0x%04x refused" $data $addr]
    }
}

proc reg_read {addr} {
    set r [tap_access $::IR_ACCESS 0 $addr 0]
    if {[lindex $r 1] != 0} {
        fail [format "read of 0x%04x refused" $addr]
    }
    return [lindex $r 2]
}

proc status_read {} {
    return [lindex [tap_access $::IR_STATUS 0 0 0] 2]
}

# ----------------------------------------------------------------------------
# IDCODE
# ----------------------------------------------------------------------------
irscan smb.tap $IR_IDCODE
set id [expr 0x[drscan smb.tap 32 0]]
if {$id != $smb_idcode} {
    fail [format "IDCODE 0x%08x, expected 0x%08x" $id $smb_idcode]
}
echo [format "IDCODE 0x%08x" $id]

# ----------------------------------------------------------------------------
# Group 0 on controller 0 with one A instance
# ----------------------------------------------------------------------------
set inst_cfg [expr {1 | (0 << 4) | (1 << 8)}]
set inst_addr [expr {$REG_INST_CFG + 4 * $smb_inst}]

reg_write $REG_TOPO $smb_topo_a
reg_write $inst_addr $inst_cfg
reg_write $REG_GROUP_CFG 0x00
reg_write $REG_GROUP_EN 0x1

if {[reg_read $inst_addr] != $inst_cfg} {
    fail "INST_CFG does not read back"
}
if {[reg_read $REG_TOPO] != $smb_topo_a} {
    fail "TOPO\[A\] does not read back"
}

# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
reg_write $REG_CMD 0x1

set status 0
for {set k 0} {$k < 100} {incr k} {
    set status [status_read]
    if {$status & $STATUS_DONE} {
        break
    }
}
echo [format "STATUS 0x%08x after %d polls" $status [expr {$k + 1}]]

if {!($status & $STATUS_DONE)} {
    fail "DONE never set"
}
if {$status & $STATUS_BUSY} {
    fail "BUSY set with DONE"
}
set failed [expr {($status & $STATUS_FAIL) != 0}]
if {$failed != $smb_expect_fail} {
    fail "FAIL is $failed, expected $smb_expect_fail"
}
set inst_fail [reg_read $REG_INST_FAIL]
if {$inst_fail != ($smb_expect_fail << $smb_inst)} {
    fail [format "INST_FAIL_LO 0x%08x" $inst_fail]
}

echo "SMB PASS"
shutdown
