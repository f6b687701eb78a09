# read by make after each Verilator model's own makefile. Every model compiles
# the same runtime files again, so these compiles go through ccache where it is
# installed, and a later model with the same flags takes the first one's objects.
RUNTIME_CCACHE := $(shell command -v ccache)

$(VK_GLOBAL_OBJS): private OBJCACHE = $(if $(RUNTIME_CCACHE),$(RUNTIME_CCACHE))
