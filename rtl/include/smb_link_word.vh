// ============================================================================
// smb_link_word.vh : fuse link control word of a tile
// ============================================================================
// Included inside a module body, after smb_defs.vh.

  function [`SMB_LINK_W-1:0] control_word;
    input [3:0] op;
    input [`SMB_TILE_W-1:0] tile;
    begin
      control_word = {`SMB_LINK_W{1'b0}};
      control_word[`SMB_LINK_KIND_HI:`SMB_LINK_KIND_LO] = `SMB_LINK_CTRL;
      control_word[`SMB_LCTL_OP_HI:`SMB_LCTL_OP_LO] = op;
      control_word[`SMB_LCTL_TILE_HI:`SMB_LCTL_TILE_LO] = tile;
    end
  endfunction
