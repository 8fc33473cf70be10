# The scheduler's register-file macros are placed in columns with their pins
# facing each other. At the block's 2 um halo the channel between two columns
# was 2.9 um wide, and detailed route left 677 spacing violations in it.
export MACRO_PLACE_HALO = 6 6
