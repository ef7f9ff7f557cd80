// ============================================================================
// runner.h : test registration and per-test context
// ============================================================================
#ifndef SMB_RUNNER_H
#define SMB_RUNNER_H

#include <cstdint>
#include <string>
#include <vector>

class Tb;

enum TestConfigs {
    CFG_REDUCED = 1,
    CFG_FULL    = 2,
    CFG_BOTH    = 3
};

// configuration this binary was built for
int build_config();
const char* build_config_name();

class TestCtx {
 public:
    uint64_t seed = 1;
    std::string name;

    // records a failure with a message when cond is false, returns cond
    bool check(bool cond, const char* fmt, ...) __attribute__((format(printf, 3, 4)));
    void fail(const char* fmt, ...) __attribute__((format(printf, 2, 3)));
    void note(const char* fmt, ...) __attribute__((format(printf, 2, 3)));

    int failures() const { return failures_; }
    const std::string& first_message() const { return first_message_; }

 private:
    void record(const std::string& message);

    int failures_ = 0;
    std::string first_message_;
};

using TestFn = void (*)(Tb&, TestCtx&);

struct TestEntry {
    std::string name;
    int configs;
    TestFn fn;
    std::string file;
};

bool register_test(const char* name, int configs, TestFn fn, const char* file);
const std::vector<TestEntry>& test_registry();

int run_tests(int argc, char** argv);

#define SMB_TEST(name, configs)                                                      \
    static void smb_test_##name(Tb& tb, TestCtx& ctx);                               \
    static const bool smb_test_registered_##name =                                   \
        register_test(#name, configs, smb_test_##name, __FILE__);                    \
    static void smb_test_##name(Tb& tb __attribute__((unused)),                      \
                                TestCtx& ctx __attribute__((unused)))

#endif
