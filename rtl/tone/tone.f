rtl/tone/da_tone_curve.sv
rtl/tone/da_tone.sv
