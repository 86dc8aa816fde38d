swr_ifft_rom.sv
swr_ifft_dline.sv
swr_ifft_stage.sv
swr_ifft_twiddle_mult.sv
swr_ifft_twiddle.sv
swr_ifft_twiddle_const.sv
swr_ifft_norm.sv
swr_ifft.sv
