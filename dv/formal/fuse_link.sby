[tasks]
order_equal
order_slow_tx
order_slow_rx
bounds_equal
bounds_slow_tx
bounds_slow_rx

[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
# Unit clock half periods are counted in proof clock cycles: 1 to 2 on both
# sides in the equal tasks (ratios 1:2 to 2:1), and 3 to 4 against 1 where
# one side is slow (ratios 3:1 to 4:1). DELIVER_MAX is in receiver cycles.
order_equal:    read_slang -I include -G TX_HALF_MIN=1 -G TX_HALF_MAX=2 -G RX_HALF_MIN=1 -G RX_HALF_MAX=2 --top fuse_link_pair smb_fuse_link.v smb_sync.v fuse_link_formal.sv
order_slow_tx:  read_slang -I include -G TX_HALF_MIN=3 -G TX_HALF_MAX=4 -G RX_HALF_MIN=1 -G RX_HALF_MAX=1 --top fuse_link_pair smb_fuse_link.v smb_sync.v fuse_link_formal.sv
order_slow_rx:  read_slang -I include -G TX_HALF_MIN=1 -G TX_HALF_MAX=1 -G RX_HALF_MIN=3 -G RX_HALF_MAX=4 --top fuse_link_pair smb_fuse_link.v smb_sync.v fuse_link_formal.sv
bounds_equal:   read_slang -I include -D BOUNDS_CHECK -G WIDTH=1 -G TX_HALF_MIN=1 -G TX_HALF_MAX=2 -G RX_HALF_MIN=1 -G RX_HALF_MAX=2 -G DELIVER_MAX=7 --top fuse_link_pair smb_fuse_link.v smb_sync.v fuse_link_formal.sv
bounds_slow_tx: read_slang -I include -D BOUNDS_CHECK -G WIDTH=1 -G TX_HALF_MIN=3 -G TX_HALF_MAX=4 -G RX_HALF_MIN=1 -G RX_HALF_MAX=1 -G DELIVER_MAX=9 --top fuse_link_pair smb_fuse_link.v smb_sync.v fuse_link_formal.sv
bounds_slow_rx: read_slang -I include -D BOUNDS_CHECK -G WIDTH=1 -G TX_HALF_MIN=1 -G TX_HALF_MAX=1 -G RX_HALF_MIN=3 -G RX_HALF_MAX=4 -G DELIVER_MAX=5 --top fuse_link_pair smb_fuse_link.v smb_sync.v fuse_link_formal.sv
prep -top fuse_link_pair

[files]
include/smb_defs.vh ../../rtl/include/smb_defs.vh
../../rtl/smb_fuse_link.v
../../rtl/smb_sync.v
fuse_link_formal.sv
