# read by make after the top-level coverage model's own makefile, so that the
# files that evaluate the design are compiled at -O1 and the rest at -O0. The
# testbench's coroutines fill the other fast-path files, some of them tens of
# megabytes, and at -O1 one of these alone compiled for over 11 minutes.
DESIGN_CPP := $(shell grep -L '^VlCoroutine' $(addsuffix .cpp,$(VM_CLASSES_FAST)))
DESIGN_OBJS := $(DESIGN_CPP:.cpp=.o)

OPT_FAST = -O0
OPT_SLOW = -O0
OPT_GLOBAL = -O0

# a header precompiled at another level is refused, so these files get one of
# their own. The settings are private because the shared header is still a
# prerequisite of these files and must keep -O0.
$(DESIGN_OBJS): private OPT_FAST = -O1
$(DESIGN_OBJS): private VK_PCH_I_FAST = $(CFG_CXXFLAGS_PCH_I) $(VK_PCH_H).design$(CFG_GCH_IF_CLANG)
$(DESIGN_OBJS): $(VK_PCH_H).design.gch

%.design.gch: %
	$(OBJCACHE) $(CXX) -O1 $(CXXFLAGS) $(CPPFLAGS) $(CFG_CXXFLAGS_PCH) $< -o $@
