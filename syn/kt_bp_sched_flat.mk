# The window banks and the inverse store take 196 register-file macros of
# 64 x 64 and the step rows 14 of 32 x 46, about half of a core at the
# default utilization, so the core is made larger to leave the macro pins
# channels.
export CORE_UTILIZATION = 30
