# read after the generated makefile of the top model, in its object folder
tb_topsmoke.o: $(TOPSMOKE_SOURCE)
	$(OBJCACHE) $(CXX) $(CXXFLAGS) $(CPPFLAGS) $(OPT_FAST) -c -o $@ $<

$(TOPSMOKE_BIN): tb_topsmoke.o $(filter rpk_coverage_dump.o,$(VK_USER_OBJS)) $(VK_GLOBAL_OBJS) $(VM_PREFIX)__ALL.a
	$(LINK) $(LDFLAGS) $^ $(LOADLIBES) $(LDLIBS) $(LIBS) $(SC_LIBS) -o $@
