# Warnings from slang's default set and -Wextra fail the build.
-Wextra
-Werror
