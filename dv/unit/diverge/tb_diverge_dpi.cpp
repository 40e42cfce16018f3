// The RAM model registers itself for fault injection, and this testbench flips bits by name instead
extern "C" void gsc_ram_register(const char* path, int depth, int width) {
  (void)path;
  (void)depth;
  (void)width;
}
