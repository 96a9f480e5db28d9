module ftb_cover_exit;
  import "DPI-C" function void ftb_cover_write_on_exit();

  initial ftb_cover_write_on_exit();
endmodule

bind tb_top ftb_cover_exit u_cover_exit ();
