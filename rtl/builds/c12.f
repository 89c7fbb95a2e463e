-GFFT_POINTS=2048
-GCHANNELS=12
-GSAMPLE_WIDTH=2
-GCODE_CHIPS=1023
-GACC_WIDTH=24
