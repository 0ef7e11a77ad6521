memory
blackbox da_skid* da_tone_interp* da_tone_grid* da_elastic*
flatten
expose -evert c:u_skid c:u_interp c:u_grid c:u_buffer
expose -cut w:frame_enable w:frame_bank w:frame_ir_bank
expose w:frame_grid w:column_q w:row_q w:row_first_q w:row_second_q w:row_fraction_q
