// Upsets of triplicated register copies

#ifndef TCJ_UPSET_H
#define TCJ_UPSET_H

#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace tcjtb {

// Register q of one copy instance, found by its path under tcj_top
class CopyRegister {
 public:
  CopyRegister(const std::string& instance, int copy);
  std::vector<uint32_t> read() const;
  void write(const std::vector<uint32_t>& words) const;
  void flip(int bit) const;
  int width() const { return width_; }
  const std::string& path() const { return path_; }

 private:
  std::string path_;
  void* handle_ = nullptr;
  int width_ = 0;
};

// The three copies of one triplicated register
struct Triplicated {
  explicit Triplicated(const std::string& instance);
  std::string instance;
  std::array<CopyRegister, 3> copies;
  int width() const { return copies[0].width(); }
  bool agree() const;
  std::vector<uint32_t> value() const { return copies[0].read(); }
};

// Every triplicated register under tcj_top, found by its copy instances, with its width
struct FoundRegister {
  std::string instance;
  int width = 0;
};
std::vector<FoundRegister> find_triplicated();

bool bit_of(const std::vector<uint32_t>& words, int bit);
std::string hex_words(const std::vector<uint32_t>& words);

}  // namespace tcjtb

#endif
