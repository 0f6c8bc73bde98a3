// slang waivers, each under the line that gives its reason
