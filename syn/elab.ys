# Elaboration check of bn_top

# Declare the platform cells as black boxes
# The wrappers instantiate the ICG cell and the fakeram and fakeregfile macros by name under
# SYNTHESIS, so no latch model is read and none has to be waived.
read_verilog -lib <<EOT
module ICGx1_ASAP7_75t_R (input CLK, input ENA, input SE, output GCLK);
endmodule
module fakeram7_256x256 (input clk, input ce_in, input we_in, input [7:0] addr_in,
                         input [255:0] wd_in, output [255:0] rd_out);
endmodule
module fakeram7_64x256 (input clk, input ce_in, input we_in, input [5:0] addr_in,
                        input [255:0] wd_in, output [255:0] rd_out);
endmodule
module fakeram7_256x32 (input clk, input ce_in, input we_in, input [7:0] addr_in,
                        input [31:0] wd_in, output [31:0] rd_out);
endmodule
module fakeregfile_64x64 (input wclk, input wen_in, input [5:0] waddr_in, input [63:0] wdata_in,
                          input [63:0] wmask_in, input rclk, input ren_in, input [5:0] raddr_in,
                          output [63:0] rdata_out);
endmodule
EOT

# Read the shipped file list
# Processes are left for proc, so the undriven check below sees only the frontend's own x values.
read_slang --no-proc -D SYNTHESIS --top bn_top -f rtl/bn_top.f

# Mark the nets left undriven
# The slang frontend ties an undriven variable to x through a buffer, which check cannot see,
# so those x values are replaced by anyseq cells before proc adds x values of its own. Other x
# values, such as an index past the end of an array, are left alone.
hierarchy -check -top bn_top
setundef -anyseq t:$buf

# Elaborate
proc
flatten
opt_clean -purge
stat

# Find latches, loops and multiply driven nets
check -noinit -nolatches -assert

# Find undriven nets that are used
select -assert-none t:$anyseq %co w:* %i

# Find synchronizers that sample logic
# The frontend keeps each bn_sync chain as a memory named stage_q. Its data inputs are traced back
# through the port buffers, and every cell found there must be a flop or an earlier stage of the
# chain, because a gate can be sampled mid-glitch by the other clock. Ports are accepted, because
# the controller drives its configuration space from its own registers. The offending cells and
# their source lines are printed to the log.
select -set sync_write t:$memwr_v2 r:MEMID=*.stage_q %i
select -assert-min 4 @sync_write
select -set sync_cone @sync_write %ci1:+$memwr_v2[DATA] %ci*:+$buf[A,Y]
select -set sync_driver @sync_cone %ci1 @sync_cone %d c:* %i
select -set sync_flop t:*dff* t:$memrd_v2 r:MEMID=*.stage_q %i %u
select -assert-min 4 @sync_driver @sync_flop %i
printattrs @sync_driver @sync_flop %d
select -assert-none @sync_driver @sync_flop %d
