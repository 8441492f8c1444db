// Completion buffer size of the RTL comparison run

// The testbench passes no completion buffer size to bn_top, so the RTL run of make gl-rtl
// takes the netlist's size here. Without it the RTL keeps 32 KB and forwards reads that the
// 8 KB netlist holds back for space.
module bn_gl_rtl_sizes;

  defparam bn_tb_top.u_top.CBUF_BYTES = `BN_GL_CBUF_BYTES;

  initial begin
    $display("gl_rtl: completion buffer of %0d bytes", bn_tb_top.u_top.CBUF_BYTES);
  end

endmodule

bind bn_tb_top bn_gl_rtl_sizes u_gl_rtl_sizes ();
