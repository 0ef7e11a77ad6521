rtl/tone/da_tone_locate.sv
rtl/tone/da_tone_grid.sv
rtl/tone/da_tone_interp.sv
rtl/tone/da_tone_apply.sv
rtl/tone/da_tone_curve.sv
rtl/tone/da_tone.sv
