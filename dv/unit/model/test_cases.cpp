#include <algorithm>
#include <dirent.h>
#include <fstream>
#include <sstream>
#include <string>
#include <vector>

#include "../../asm/gsc_asm.h"
#include "../../model/gsc_case.h"
#include "../../model/gsc_model.h"
#include "check.h"

using check::expect;

// Every kernel case assembles, parses and ends with the status its header names
void test_cases(const std::string& directory) {
  std::vector<std::string> names;
  if (DIR* dir = opendir(directory.c_str())) {
    while (dirent* entry = readdir(dir)) {
      std::string name = entry->d_name;
      if (name.size() > 2 && name.substr(name.size() - 2) == ".s" && name.rfind("sys_", 0) != 0)
        names.push_back(name);
    }
    closedir(dir);
  }
  std::sort(names.begin(), names.end());
  expect(names.size() >= 20, "kernel cases found in " + directory);

  for (const std::string& name : names) {
    std::ifstream file(directory + "/" + name);
    std::stringstream text;
    text << file.rdbuf();
    std::string source = text.str();

    gsc::CaseHeader header;
    std::string error = gsc::parse_case_header(source, header);
    expect(error.empty(), name + ": header: " + error);
    size_t second = source.find('\n');
    expect(second != std::string::npos && source.compare(second + 1, 2, "# ") == 0,
           name + ": second line describes the case");
    gsc::AsmResult code = gsc::assemble(source, gsc::kCaseCodeBase);
    expect(code.ok, name + ": " + code.error);
    if (!error.empty() || !code.ok) continue;

    for (bool merge : header.merge) {
      gsc::ModelConfig config;
      config.merge_en = merge;
      gsc::Model model(config);
      model.memory().load64(gsc::kCaseCodeBase, code.code);
      for (const gsc::ErrorRegion& region : header.errors) model.add_error_region(region);
      for (unsigned cta = 0; cta < header.ctas; cta++) {
        gsc::CtaResult result = model.run_cta(gsc::case_desc(header, cta));
        std::string what = name + " cta " + std::to_string(cta) + (merge ? "" : " without merge");
        expect(result.status == header.expect,
               what + ": status " + std::to_string(int(result.status)) + " " + model.diagnostic());
        expect(result.has_error == (header.expect != gsc::Status::Ok), what + ": error record");
        expect(result.regs.size() == header.threads, what + ": every thread reported");
      }
    }
  }
}
