# Large generated files
LARGE_OBJECTS := $(patsubst %.cpp,%.o,$(notdir $(shell find . -maxdepth 1 -name '*.cpp' -size +8M)))

# Compile each at -O0, without the precompiled header of the -O1 files
$(LARGE_OBJECTS): private override OPT_FAST := -O0
$(LARGE_OBJECTS): private override VK_PCH_I_FAST :=
